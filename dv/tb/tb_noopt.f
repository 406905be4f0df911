+define+RDG_BUILD_NOOPT
-f rtl/rdg_noopt.f
-f rtl/macros/macros.f
-f dv/tb/bench.f
