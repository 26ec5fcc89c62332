// =============================================================================
// nsd_tests_audit.svh
// Short-fault cause priority and wrong-sign runs
// =============================================================================

  // ---------------------------------------------------------------------------
  // Short-fault causes meeting in one window
  // ---------------------------------------------------------------------------
  // At the reset limits, three windows each carry two short faults, so that
  // two causes fail together, and a fourth carries one. The primary cause
  // is the lower cause value, the other stays in the mask, and each cause
  // counter counts only the windows of which it is the primary cause. Clean
  // windows lie between the faulty ones.
  localparam int  AUDIT_GAP_PAIRS   = 24;
  localparam real AUDIT_DC_COUNTS   = 100.0;
  localparam int  AUDIT_SEGMENT     = 128;
  localparam real AUDIT_TONE_LEVEL  = 0.25;
  localparam int  AUDIT_TONE_PAIRS  = 256;
  localparam real AUDIT_LOW_GAIN    = 0.3;
  localparam int  AUDIT_LOW_PAIRS   = 128;

  typedef enum int {
    AUDIT_FAULT_GAP,
    AUDIT_FAULT_DC,
    AUDIT_FAULT_TONE,
    AUDIT_FAULT_LOW
  } audit_fault_e;

  function automatic void audit_fault(input audit_fault_e fault, input longint plant_at);
    case (fault)
      AUDIT_FAULT_GAP:  void'(nsd_plant_fault("gap", 0, plant_at, AUDIT_GAP_PAIRS, 0.0));
      AUDIT_FAULT_DC:
        void'(nsd_plant_fault("dc_jump", RAIL_OBS_Q, plant_at, AUDIT_SEGMENT, AUDIT_DC_COUNTS));
      AUDIT_FAULT_TONE:
        void'(nsd_plant_fault("const_env", 0, plant_at, AUDIT_TONE_PAIRS, AUDIT_TONE_LEVEL));
      default:
        void'(nsd_plant_fault("idle", 0, plant_at, AUDIT_LOW_PAIRS, AUDIT_LOW_GAIN));
    endcase
  endfunction

  function automatic cause_e audit_cause(input audit_fault_e fault);
    case (fault)
      AUDIT_FAULT_GAP:  return CAUSE_GAP_RUN;
      AUDIT_FAULT_DC:   return CAUSE_DC;
      AUDIT_FAULT_TONE: return CAUSE_CREST;
      default:          return CAUSE_BLOCK_LEVEL;
    endcase
  endfunction

  task automatic test_audit_short_priority();
    audit_fault_e first_fault [4] = '{AUDIT_FAULT_GAP, AUDIT_FAULT_DC, AUDIT_FAULT_TONE,
                                      AUDIT_FAULT_LOW};
    audit_fault_e second_fault[4] = '{AUDIT_FAULT_DC, AUDIT_FAULT_TONE, AUDIT_FAULT_LOW,
                                      AUDIT_FAULT_LOW};
    longint       n;
    int           primaries[CAUSES];

    // A 100-count offset on one observation rail raises the segment's y power
    // by about 0.8 octave, so the segment gain test is widened to keep its
    // cause out of the way
    cfg.gain_tol = '1;
    obs2_clear();
    obs2_start();
    n = window_cycles();
    wait_verdicts(3, 5 * n + 20_000);
    primaries = '{default: 0};

    for (int item = 0; item < 4; item++) begin
      framer_t     state;
      longint      plant_at;
      int          seq;
      cause_e      first_cause;
      cause_e      second_cause;
      cause_mask_t mask;

      // Segment 2 and segments 5 to 6, so the two faults never share a block
      obs2_wait_pair(2 * AUDIT_SEGMENT, state, plant_at);
      seq = state.seq;
      audit_fault(first_fault[item], plant_at);
      if (item < 3) audit_fault(second_fault[item], plant_at + 3 * AUDIT_SEGMENT);
      obs2_wait_verdict(seq + 1, 4 * n + 20_000);

      first_cause  = audit_cause(first_fault[item]);
      second_cause = audit_cause(second_fault[item]);
      mask         = obs2_window(seq).mask;
      obs2_report("short_priority", seq);
      $display("%s: window %0d with %s and %s faults, cause %s, mask 0x%05x", test_name, seq,
               first_cause.name(), second_cause.name(), cause_name(int'(obs2_window(seq).cause)),
               mask);
      expect_seq_cause(seq, first_cause, first_cause);
      expect_true(mask[first_cause] && mask[second_cause], $sformatf(
                  "window %0d: mask 0x%05x lacks %s or %s", seq, mask, first_cause.name(),
                  second_cause.name()));
      expect_seq_cause(seq + 1, CAUSE_NONE, CAUSE_NONE);
      primaries[first_cause]++;
    end

    foreach (first_fault[item]) begin
      cause_e      cause;
      int unsigned counter;

      cause = audit_cause(first_fault[item]);
      reg_read(reg_cause_counter(int'(cause)), counter);
      $display("%s: CNT_CAUSE(%s) reads %0d, %0d windows with it as the primary cause", test_name,
               cause.name(), counter, primaries[cause]);
      expect_true(counter == obs_cause_count[cause] && counter == primaries[cause], $sformatf(
                  "CNT_CAUSE(%s) reads %0d, %0d verdicts, %0d placed", cause.name(), counter,
                  obs_cause_count[cause], primaries[cause]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests by name
  // ---------------------------------------------------------------------------
  // The wrong-sign runs with the Q optimum at the centre, at the window
  // lengths that operating.list runs with the Q optimum 15 codes away.
  task automatic run_audit_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "short_fault_priority": test_audit_short_priority();
      "wd_wrong_sign_16k":    test_track_wrong_sign(14, 0, 1'b0);
      "wd_wrong_sign_64k":    test_track_wrong_sign(16, 0, 1'b0);
      default:                known = 1'b0;
    endcase
  endtask
