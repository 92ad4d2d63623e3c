+define+UB_BUILD_LARGE
-F ../../rtl/ub_llrf_large.f
-F tb.f
