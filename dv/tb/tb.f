-f rtl/rdg.f
-f rtl/macros/macros.f
-f dv/tb/bench.f
