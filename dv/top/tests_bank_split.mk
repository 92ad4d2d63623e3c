# One bank per frame: banks land under open amplitude/phase and SEL loops, and
# every frame's drive is checked against the model run with the bank of its
# clock 4m + 31
TOP_NAMES += bank-split
BANK_SPLIT_EXPECT := $(BUILD)/bank-split/bank_split.txt
# Clock after 4m in which the drive of frame m is presented in amplitude/phase
# mode and SEL. Left empty, the bench takes the figure of its loop timing.
BANK_SPLIT_DRIVE_CLOCK ?=
bank_split_args = +bank_split_expect=$(BANK_SPLIT_EXPECT) \
  $(if $(BANK_SPLIT_DRIVE_CLOCK),+bank_split_drive_clock=$(BANK_SPLIT_DRIVE_CLOCK))
top_args_bank-split_small = $(bank_split_args)
top_args_bank-split_large = $(bank_split_args)

$(BANK_SPLIT_EXPECT): $(MODEL_SOURCES)
	@mkdir -p $(dir $@)
	PYTHONPATH=$(MODEL_DIR) $(PYTHON) -m ub_model.bank_split $@

test-top-bank-split-small test-top-bank-split-large: $(BANK_SPLIT_EXPECT)
