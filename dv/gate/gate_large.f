+define+UB_BUILD_LARGE
-F packages.f
-F ../top/tb.f
