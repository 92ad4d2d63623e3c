-F ../../rtl/ub_llrf_small.f
-F tb.f
