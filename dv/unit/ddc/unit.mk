# Front end, DDC and detector: stimulus, simulation, comparison with the reference model

PYTHON ?= python3
DDC_SEED ?= 1
DDC_BUILD ?= build/ddc
DDC_FILES ?= dv/unit/ddc/files.f

.PHONY: test-ddc
test-ddc:
	@mkdir -p $(DDC_BUILD)
	$(PYTHON) scripts/gen_cordic_atan.py --check rtl/ub_cordic_atan_pkg.sv
	$(PYTHON) dv/unit/ddc/gen_stimulus.py --out $(DDC_BUILD)
	@rm -f $(DDC_BUILD)/ddc_out.txt
	$(call ub_sim,$(DDC_FILES),tb_ddc,$(DDC_SEED),+stim_dir=$(DDC_BUILD),$(DDC_BUILD)/sim.log)
	$(PYTHON) dv/unit/ddc/check_results.py --dir $(DDC_BUILD)

UNIT_TESTS += test-ddc
