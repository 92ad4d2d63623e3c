+define+UB_SRAM_MACROS
+define+FUNCTIONAL
-F files.f
