+define+RDG_BUILD_LAYOUT
-f rtl/rdg_layout.f
-f rtl/macros/macros.f
-f dv/tb/bench.f
