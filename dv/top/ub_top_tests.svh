// Top-level tests, included inside ub_top_tb

  // CLOCK BUDGETS
  function automatic longint test_budget(input string name);
    case (name)
      "apb":         return 6000;
      "apb-random":  return 40000;
      "ratio-refuse": return 4000;
      "limit-change": return 4000;
      "overrange":   return 6000;
      "latency":     return 6000;
      "hold-iq":     return LOOP_CLOCKS + 1000;
      "hold-ap":     return LOOP_CLOCKS + 1000;
      "ramp":        return 9000;
      "mode-switch": return 7000;
      "ref-sweep":   return 22000;
      "pll-lock":    return 26000;
      "rotator":     return 9000;
      "word-overflow": return 4000;
      "trip":        return 20000;
      "trip-rearm":  return 12000;
      "trip-commit": return 12000;
      "trip-mode":   return 9000;
      default: begin
        longint group_budget;
        if (dropout_budget(name, group_budget)) return group_budget;
        if (capture_budget(name, group_budget)) return group_budget;
        if (tuner_budget(name, group_budget)) return group_budget;
        if (tuner_steps_budget(name, group_budget)) return group_budget;
        if (sel_loop_budget(name, group_budget)) return group_budget;
        if (sel_pull_budget(name, group_budget)) return group_budget;
        if (sel_host_budget(name, group_budget)) return group_budget;
        if (sel_trip_budget(name, group_budget)) return group_budget;
        if (ff_loop_budget(name, group_budget)) return group_budget;
        if (ff_host_budget(name, group_budget)) return group_budget;
        if (ff_trip_budget(name, group_budget)) return group_budget;
        if (vs_loop_budget(name, group_budget)) return group_budget;
        if (vs_mode_budget(name, group_budget)) return group_budget;
        if (vs_trip_budget(name, group_budget)) return group_budget;
        if (pulse_ops_budget(name, group_budget)) return group_budget;
        if (pulse_loop_budget(name, group_budget)) return group_budget;
        if (bank_split_budget(name, group_budget)) return group_budget;
        if (tuner_mode_budget(name, group_budget)) return group_budget;
        if (tuner_pulse_budget(name, group_budget)) return group_budget;
        if (rot_prep_budget(name, group_budget)) return group_budget;
        if (commit_edge_budget(name, group_budget)) return group_budget;
        if (clock_pins_budget(name, group_budget)) return group_budget;
        if (rule_pins_budget(name, group_budget)) return group_budget;
        return 1000;
      end
    endcase
  endfunction

  task automatic run_test(input string name);
    case (name)
      "apb":       test_apb();
      "apb-random": test_apb_random();
      "ratio-refuse": test_ratio_refuse();
      "limit-change": test_limit_change();
      "overrange": test_overrange();
      "latency":   test_latency();
      "hold-iq":   test_hold(1'b0);
      "hold-ap":   test_hold(1'b1);
      "ramp":      test_ramp();
      "mode-switch": test_mode_switch();
      "ref-sweep": test_ref_sweep();
      "pll-lock":  test_pll_lock();
      "rotator":   test_rotator();
      "word-overflow": test_word_overflow();
      "trip":      test_trip();
      "trip-rearm": test_trip_rearm();
      "trip-commit": test_trip_commit();
      "trip-mode": test_trip_mode();
      default: begin
        bit known;
        run_dropout_test(name, known);
        if (!known) run_capture_test(name, known);
        if (!known) run_tuner_test(name, known);
        if (!known) run_tuner_steps_test(name, known);
        if (!known) run_sel_loop_test(name, known);
        if (!known) run_sel_pull_test(name, known);
        if (!known) run_sel_host_test(name, known);
        if (!known) run_sel_trip_test(name, known);
        if (!known) run_ff_loop_test(name, known);
        if (!known) run_ff_host_test(name, known);
        if (!known) run_ff_trip_test(name, known);
        if (!known) run_vs_loop_test(name, known);
        if (!known) run_vs_mode_test(name, known);
        if (!known) run_vs_trip_test(name, known);
        if (!known) run_pulse_ops_test(name, known);
        if (!known) run_pulse_loop_test(name, known);
        if (!known) run_bank_split_test(name, known);
        if (!known) run_tuner_mode_test(name, known);
        if (!known) run_tuner_pulse_test(name, known);
        if (!known) run_rot_prep_test(name, known);
        if (!known) run_commit_edge_test(name, known);
        if (!known) run_clock_pins_test(name, known);
        if (!known) run_rule_pins_test(name, known);
        if (!known) check(1'b0, $sformatf("unknown test %s", name));
      end
    endcase
  endtask

  // COMMON SET-UP
  task automatic start_synth(input logic [47:0] word);
    write_freq(word);
    commit_and_wait(32'h1 << COMMIT_SYNTH_BIT, 300);
  endtask

  task automatic write_loop_gains(input int unsigned ch);
    write_chan(ch, REG_SP_AMP, HOLD_IQ_SP_AMP);
    write_chan(ch, REG_SP_PHASE, HOLD_IQ_SP_PHASE);
    write_chan(ch, REG_KP_RE, 32'(HOLD_IQ_KP_RE));
    write_chan(ch, REG_KP_IM, 32'(HOLD_IQ_KP_IM));
    write_chan(ch, REG_KI_RE, 32'(HOLD_IQ_KI_RE));
    write_chan(ch, REG_KI_IM, 32'(HOLD_IQ_KI_IM));
    write_chan(ch, REG_AP_KP_AMP, 32'(HOLD_IQ_AP_KP_AMP));
    write_chan(ch, REG_AP_KP_PHASE, 32'(HOLD_IQ_AP_KP_PHASE));
    write_chan(ch, REG_AP_KI_AMP, 32'(HOLD_IQ_AP_KI_AMP));
    write_chan(ch, REG_AP_KI_PHASE, 32'(HOLD_IQ_AP_KI_PHASE));
    write_chan(ch, REG_CAV_TAP + 10'h00, 32'(LOOP_TAP_RE_0));
    write_chan(ch, REG_CAV_TAP + 10'h04, 32'(LOOP_TAP_IM_0));
    write_chan(ch, REG_CAV_TAP + 10'h08, 32'(LOOP_TAP_RE_1));
    write_chan(ch, REG_CAV_TAP + 10'h0C, 32'(LOOP_TAP_IM_1));
    write_chan(ch, REG_CAV_TAP + 10'h10, 32'(LOOP_TAP_RE_2));
    write_chan(ch, REG_CAV_TAP + 10'h14, 32'(LOOP_TAP_IM_2));
  endtask

  function automatic real sign18(input logic [31:0] value);
    return real'($signed(value[17:0]));
  endfunction

  `include "ub_top_tests_host.svh"
  `include "ub_top_tests_loop.svh"
  `include "ub_top_tests_synth.svh"
  `include "ub_top_tests_trip.svh"
  `include "ub_top_tests_dropout.svh"
  `include "ub_top_tests_capture.svh"
  `include "ub_top_tests_tuner.svh"
  `include "ub_top_tests_tuner_steps.svh"
  `include "ub_top_tests_sel_loop.svh"
  `include "ub_top_tests_sel_pull.svh"
  `include "ub_top_tests_sel_host.svh"
  `include "ub_top_tests_sel_trip.svh"
  `include "ub_top_tests_ff_loop.svh"
  `include "ub_top_tests_ff_host.svh"
  `include "ub_top_tests_ff_trip.svh"
  `include "ub_top_tests_vs_loop.svh"
  `include "ub_top_tests_vs_mode.svh"
  `include "ub_top_tests_vs_trip.svh"
  `include "ub_top_tests_pulse_host.svh"
  `include "ub_top_tests_pulse_loop.svh"
  `include "ub_top_tests_pulse_ops.svh"
  `include "ub_top_tests_bank_split.svh"
  `include "ub_top_tests_tuner_mode.svh"
  `include "ub_top_tests_tuner_pulse.svh"
  `include "ub_top_tests_rot_prep.svh"
  `include "ub_top_tests_commit_edge.svh"
  `include "ub_top_tests_clock_pins.svh"
  `include "ub_top_tests_rule_pins.svh"
