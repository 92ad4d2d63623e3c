PYTHON ?= python3
PLL_SEED ?= 1

.PHONY: test-pll
test-pll:
	@mkdir -p build/pll
	$(PYTHON) dv/unit/pll/gen_pll_vectors.py --out build/pll --seed $(PLL_SEED)
	$(call ub_sim,dv/unit/pll/files.f,tb_ub_ref_pll,$(PLL_SEED),+vectors=build/pll,build/pll/sim.log)
	@grep -E "^(detector sweep:|loop filter:|hold:|loss frame:|lock from|closed loop:|reset in traffic:)" build/pll/sim.log

UNIT_TESTS += test-pll
