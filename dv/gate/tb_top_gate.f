+define+RDG_BUILD_LAYOUT
+define+RDG_GATE
rtl/rdg_pkg.sv
-f rtl/macros/macros.f
-f dv/tb/bench.f
