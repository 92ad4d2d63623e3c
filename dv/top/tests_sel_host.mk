# Self-excited mode: register behaviour, frequency tracker and reset
TOP_NAMES += sel-ratio-refuse sel-mode-reserved sel-window-poll sel-min-amp sel-avg sel-reset
