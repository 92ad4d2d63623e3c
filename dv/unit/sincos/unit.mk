# ub_sincos: every 20-bit phase against the rounded real result

PYTHON ?= python3
SINCOS_SEED ?= 1

.PHONY: test-sincos
test-sincos:
	$(PYTHON) scripts/gen_sincos_table.py --check
	$(call ub_sim,dv/unit/sincos/files.f,tb_ub_sincos,$(SINCOS_SEED),,build/sincos/sim.log)
	@grep -E "^worst (cosine|sine) error" build/sincos/sim.log

UNIT_TESTS += test-sincos
