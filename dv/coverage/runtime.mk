# Run-time library of the Verilator makefile read before this one, and its compile flags
coverage-runtime: $(VK_GLOBAL_OBJS)

coverage-runtime-flags:
	@echo $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS) $(VK_GLOBAL_OBJS)
