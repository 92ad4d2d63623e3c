# Self-excited mode: tuner pull-in, handover to each locked mode and entry
# from each, against the SEL model's cases
TOP_NAMES += sel-pull-in sel-handover-iq sel-handover-ap sel-entry-iq sel-entry-ap
