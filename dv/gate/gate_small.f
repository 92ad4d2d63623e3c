-F packages.f
-F ../top/tb.f
