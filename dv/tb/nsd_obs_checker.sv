// =============================================================================
// nsd_obs_checker.sv
// Observation path compared with the reference model
// =============================================================================

module nsd_obs_checker
  import nsd_pkg::*;
  import nsd_tb_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1,
    parameter int LOG2N_LOW    = LOG2N_MIN
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           adc_valid,
    input sample_t                        ref_i,
    input sample_t                        ref_q,
    input sample_t                        obs_i,
    input sample_t                        obs_q,
    input logic                           tx_en,
    input logic        [NUM_ELEMENTS-1:0] dac_load,
    input cfg_t                           cfg,
    input logic                           seq_fe_win_en,
    input logic        [      ELEM_W-1:0] seq_fe_elem,
    input logic                           seq_fe_blank_start,
    input logic                           seq_fe_look_en,
    input sample_bus_t                    fe_bus,
    input tail_event_t                    fe_tail,
    input fe_status_t                     fe_status,
    input logic                           fe_seq_busy,
    input logic                           fe_regs_open,
    input logic                           qual_seq_busy,
    input logic                           corr_seq_busy,
    input verdict_t                       qual_verdict,
    input qual_stats_t                    qual_stats,
    input corr_close_t                    corr_close,
    input logic                           corr_snap_valid,
    input snapshot_t                      corr_snap,
    input logic                           solver_corr_release
);

  // ---------------------------------------------------------------------------
  // Model calls of this revision
  // ---------------------------------------------------------------------------
  import "DPI-C" function void nsd_obs_cfg_block(input int block_tol);
  import "DPI-C" function void nsd_obs_cfg_short(input int gap_run, input int dc_limit,
                                                 input int crest_min, input int level_tol);

  // The model packs a tag as win_tag_t with these field positions
  localparam int TAG_BITS          = 19;
  localparam int TAG_PHI_SHIFT_LSB = 0;
  localparam int TAG_LOG2N_LSB     = TAG_PHI_SHIFT_LSB + PHI_SHIFT_W;
  localparam int TAG_ELEM_LSB      = TAG_LOG2N_LSB + LOG2N_W;
  localparam int TAG_SEQ_LSB       = TAG_ELEM_LSB + ELEM_W;

  if ($bits(win_tag_t) != TAG_BITS || TAG_SEQ_LSB + SEQ_W != TAG_BITS) begin : g_tag_layout
    $error("win_tag_t no longer matches the tag packing of the observation model");
  end

  function automatic win_tag_t model_tag(input int value);
    win_tag_t tag;
    tag.seq       = SEQ_W'(value >> TAG_SEQ_LSB);
    tag.elem      = ELEM_W'(value >> TAG_ELEM_LSB);
    tag.log2n     = LOG2N_W'(value >> TAG_LOG2N_LSB);
    tag.phi_shift = PHI_SHIFT_W'(value >> TAG_PHI_SHIFT_LSB);
    return tag;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  localparam int REPORT_LIMIT = 3;

  longint unsigned cycle;
  cfg_t            cfg_seen;
  bit              cfg_known;

  function automatic void mismatch(input string unit, input string field, input longint expected,
                                   input longint seen);
    string key = {unit, ": ", field};
    obs_mismatches++;
    if (!obs_field_errors.exists(key)) begin
      obs_field_errors[key] = 0;
      obs_field_first[key]  = longint'(cycle);
    end
    if (obs_field_errors[key] < REPORT_LIMIT) begin
      $error("%s differs from the model at cycle %0d: expected 0x%0h, seen 0x%0h", key, cycle,
             expected, seen);
    end
    obs_field_errors[key]++;
  endfunction

  function automatic void check(input string unit, input string field, input longint expected,
                                input longint seen);
    assert (expected == seen)
    else mismatch(unit, field, expected, seen);
  endfunction

  // Field by field, so that a report names the field that differs
  function automatic void check_tag(input string unit, input string field, input int expected,
                                    input win_tag_t seen);
    win_tag_t tag = model_tag(expected);
    // Names are built only for a tag that differs, because string work per
    // cycle costs more than the model
    if (seen === tag) return;
    check(unit, {field, ".seq"}, longint'(tag.seq), longint'(seen.seq));
    check(unit, {field, ".elem"}, longint'(tag.elem), longint'(seen.elem));
    check(unit, {field, ".log2n"}, longint'(tag.log2n), longint'(seen.log2n));
    check(unit, {field, ".phi_shift"}, longint'(tag.phi_shift), longint'(seen.phi_shift));
  endfunction

  // ---------------------------------------------------------------------------
  // Model outputs of the current cycle
  // ---------------------------------------------------------------------------
  int fe_service, fe_pair, fe_first, fe_last, fe_clip, fe_rail_hit, fe_abort, fe_abort_cause;
  int fe_tag, fe_phi_margin, fe_x_re, fe_x_im, fe_y_re, fe_y_im, fe_x_pow, fe_y_pow;
  int tail_valid, tail_ok, tail_halt, tail_tag;
  int v_valid, v_accept, v_block_step, v_cause, v_mask, v_tag;
  int s_tag, s_pwr_x, s_pwr_y, s_peak_x, s_clip0, s_clip1, s_clip2, s_clip3;
  int s_clip_pair, s_occ_count, s_gain_dev, s_block_dev;
  int c_valid, c_overrun, c_phi_sat, c_phi_low, c_tag;
  int n_valid, n_tag;
  int st_dc_ref_i, st_dc_ref_q, st_dc_obs_i, st_dc_obs_q, st_open, st_tail, st_next_seq;
  int b_fe, b_qual, b_corr;
  int st_phi_store[NUM_ELEMENTS];
  longint n_a, n_b_re, n_b_im, n_c, n_c1_re, n_c1_im, n_c2_re, n_c2_im, n_py;

  // One call steps the model and returns every output above, in the order of
  // nsd_model_cycle.c
  localparam int MODEL_INPUTS    = 13;
  localparam int MODEL_PHI_STORE = 55;
  localparam int MODEL_OUTPUTS   = MODEL_PHI_STORE + NUM_ELEMENTS;
  localparam int MODEL_SUMS      = 9;

  import "DPI-C" function void nsd_obs_cycle(
    input  int     elements,
    input  int     inputs [MODEL_INPUTS],
    output int     outputs[MODEL_OUTPUTS],
    output longint sums   [MODEL_SUMS]
  );

  int     model_in  [MODEL_INPUTS];
  int     model_out [MODEL_OUTPUTS];
  longint model_sums[MODEL_SUMS];

  function automatic void send_config(input cfg_t value);
    nsd_obs_cfg_frontend(int'(value.dc_en), int'(value.dc_shift), int'(value.rail_margin),
                         int'(value.tx_delay), int'(value.guard_on), int'(value.guard_off),
                         int'(value.settle_cycles), int'(value.win_log2));
    nsd_obs_cfg_qualifier(int'(value.pwr_min), int'(value.pwr_max), int'(value.papr_min),
                          int'(value.papr_max), int'(value.clip_frac), int'(value.hist_shift),
                          int'(value.occ_bin), int'(value.occ_min), int'(value.gain_tol),
                          int'(value.gap_floor));
    nsd_obs_cfg_hold(int'(value.tlm_hold));
    nsd_obs_cfg_block(int'(value.block_tol));
    nsd_obs_cfg_short(int'(value.gap_run), int'(value.dc_limit), int'(value.crest_min),
                      int'(value.level_tol));
  endfunction

  function automatic longint wide(input logic [ACC_W-1:0] value, input bit is_signed);
    return is_signed ? longint'($signed(value)) : longint'({16'b0, value});
  endfunction

  // ---------------------------------------------------------------------------
  // Every compared field
  // ---------------------------------------------------------------------------
  function automatic void compare();
    // Front end bus, every field in every cycle, because unused fields are 0
    check("front end", "fe_bus.service", fe_service, fe_bus.service);
    check("front end", "fe_bus.pair", fe_pair, fe_bus.pair);
    check("front end", "fe_bus.abort", fe_abort, fe_bus.abort);
    if (rst_n === 1'b1) begin
      check("front end", "fe_bus.first", fe_first, fe_bus.first);
      check("front end", "fe_bus.last", fe_last, fe_bus.last);
      check("front end", "fe_bus.abort_cause", fe_abort_cause, fe_bus.abort_cause);
      check_tag("front end", "fe_bus.tag", fe_tag, fe_bus.tag);
      check("front end", "fe_bus.phi_margin", fe_phi_margin, fe_bus.phi_margin);
      check("front end", "fe_bus.clip", fe_clip, fe_bus.clip);
      check("front end", "fe_bus.rail_hit", fe_rail_hit, fe_bus.rail_hit);
      check("front end", "fe_bus.x.re", fe_x_re, fe_bus.x.re);
      check("front end", "fe_bus.x.im", fe_x_im, fe_bus.x.im);
      check("front end", "fe_bus.y.re", fe_y_re, fe_bus.y.re);
      check("front end", "fe_bus.y.im", fe_y_im, fe_bus.y.im);
      check("front end", "fe_bus.x_pow", fe_x_pow, fe_bus.x_pow);
      check("front end", "fe_bus.y_pow", fe_y_pow, fe_bus.y_pow);
    end

    check("front end", "fe_tail.valid", tail_valid, fe_tail.valid);
    if (tail_valid != 0) begin
      check("front end", "fe_tail.ok", tail_ok, fe_tail.ok);
      check("front end", "fe_tail.halt", tail_halt, fe_tail.halt);
      check_tag("front end", "fe_tail.tag", tail_tag, fe_tail.tag);
    end

    if (rst_n === 1'b1) begin
      check("front end", "fe_status.dc_est_ref_i", st_dc_ref_i, fe_status.dc_est_ref_i);
      check("front end", "fe_status.dc_est_ref_q", st_dc_ref_q, fe_status.dc_est_ref_q);
      check("front end", "fe_status.dc_est_obs_i", st_dc_obs_i, fe_status.dc_est_obs_i);
      check("front end", "fe_status.dc_est_obs_q", st_dc_obs_q, fe_status.dc_est_obs_q);
      check("front end", "fe_status.window_open", st_open, fe_status.window_open);
      check("front end", "fe_status.tail_pending", st_tail, fe_status.tail_pending);
      check("front end", "fe_status.next_seq", st_next_seq, fe_status.next_seq);
      for (int elem = 0; elem < NUM_ELEMENTS; elem++) begin
        if (longint'(st_phi_store[elem]) != longint'(fe_status.phi_shift[elem]))
          check("front end", $sformatf("fe_status.phi_shift[%0d]", elem), st_phi_store[elem],
                fe_status.phi_shift[elem]);
      end
    end

    check("front end", "fe_seq_busy", b_fe, fe_seq_busy);
    check("front end", "fe_regs_open", fe_first, fe_regs_open);
    check("qualifier", "qual_seq_busy", b_qual, qual_seq_busy);
    check("correlation", "corr_seq_busy", b_corr, corr_seq_busy);

    // Correlation close report and snapshot
    // The report fields hold between reports
    check("correlation", "corr_close.valid", c_valid, corr_close.valid);
    if (rst_n === 1'b1) begin
      check("correlation", "corr_close.overrun", c_overrun, corr_close.overrun);
      check("correlation", "corr_close.phi_sat", c_phi_sat, corr_close.phi_sat);
      check("correlation", "corr_close.phi_low", c_phi_low, corr_close.phi_low);
      check_tag("correlation", "corr_close.tag", c_tag, corr_close.tag);
    end

    check("correlation", "corr_snap_valid", n_valid, corr_snap_valid);
    if (n_valid != 0) begin
      check_tag("correlation", "corr_snap.tag", n_tag, corr_snap.tag);
      check("correlation", "corr_snap.a", n_a, wide(corr_snap.a, 1'b0));
      check("correlation", "corr_snap.b_re", n_b_re, wide(corr_snap.b_re, 1'b1));
      check("correlation", "corr_snap.b_im", n_b_im, wide(corr_snap.b_im, 1'b1));
      check("correlation", "corr_snap.c", n_c, wide(corr_snap.c, 1'b0));
      check("correlation", "corr_snap.c1_re", n_c1_re, wide(corr_snap.c1_re, 1'b1));
      check("correlation", "corr_snap.c1_im", n_c1_im, wide(corr_snap.c1_im, 1'b1));
      check("correlation", "corr_snap.c2_re", n_c2_re, wide(corr_snap.c2_re, 1'b1));
      check("correlation", "corr_snap.c2_im", n_c2_im, wide(corr_snap.c2_im, 1'b1));
      check("correlation", "corr_snap.py", n_py, wide(corr_snap.py, 1'b0));
    end

    // Verdict, every field
    check("qualifier", "qual_verdict.valid", v_valid, qual_verdict.valid);
    if (v_valid != 0) begin
      check("qualifier", "qual_verdict.accept", v_accept, qual_verdict.accept);
      check("qualifier", "qual_verdict.block_step", v_block_step, qual_verdict.block_step);
      check("qualifier", "qual_verdict.cause", v_cause, qual_verdict.cause);
      check("qualifier", "qual_verdict.cause_mask", v_mask, qual_verdict.cause_mask);
      check_tag("qualifier", "qual_verdict.tag", v_tag, qual_verdict.tag);
    end

    // Statistics of the last closed window
    if (rst_n === 1'b1) begin
      check_tag("qualifier", "qual_stats.tag", s_tag, qual_stats.tag);
      check("qualifier", "qual_stats.pwr_x", s_pwr_x, qual_stats.pwr_x);
      check("qualifier", "qual_stats.pwr_y", s_pwr_y, qual_stats.pwr_y);
      check("qualifier", "qual_stats.peak_x", s_peak_x, qual_stats.peak_x);
      check("qualifier", "qual_stats.clip_rail[0]", s_clip0, qual_stats.clip_rail[0]);
      check("qualifier", "qual_stats.clip_rail[1]", s_clip1, qual_stats.clip_rail[1]);
      check("qualifier", "qual_stats.clip_rail[2]", s_clip2, qual_stats.clip_rail[2]);
      check("qualifier", "qual_stats.clip_rail[3]", s_clip3, qual_stats.clip_rail[3]);
      check("qualifier", "qual_stats.clip_pair", s_clip_pair, qual_stats.clip_pair);
      check("qualifier", "qual_stats.occ_count", s_occ_count, qual_stats.occ_count);
      check("qualifier", "qual_stats.gain_dev_max", s_gain_dev, qual_stats.gain_dev_max);
      check("qualifier", "qual_stats.block_dev_max", s_block_dev, qual_stats.block_dev_max);
    end

  endfunction

  // ---------------------------------------------------------------------------
  // Verdict order at the join
  // ---------------------------------------------------------------------------
  // Taken from the design's own fe_bus and qual_verdict. Verdicts come in
  // sequence order, except that aborted windows can pass the one closed window
  // that waits at the join, which is then owed exactly one verdict.
  typedef enum logic [1:0] {
    END_NONE,
    END_CLOSED,
    END_ABORTED
  } window_end_e;

  window_end_e      window_end   [1 << SEQ_W];
  logic [SEQ_W-1:0] order_next;
  logic [SEQ_W-1:0] order_owed;
  bit               order_owed_valid;
  int unsigned      order_passes;
  int unsigned      order_reports;

  function automatic void order_break(input string text);
    obs_seq_breaks++;
    if (order_reports < REPORT_LIMIT) $error("verdict order at cycle %0d: %s", cycle, text);
    order_reports++;
  endfunction

  function automatic void order_clear();
    foreach (window_end[seq]) window_end[seq] = END_NONE;
    order_next       = '0;
    order_owed       = '0;
    order_owed_valid = 1'b0;
  endfunction

  function automatic void order_verdict(input logic [SEQ_W-1:0] seq);
    window_end_e ended = window_end[seq];
    window_end[seq] = END_NONE;

    if (ended == END_NONE) begin
      order_break($sformatf("verdict of window %0d, which has not ended or has had one", seq));
    end else if (order_owed_valid && seq == order_owed) begin
      if (ended != END_CLOSED)
        order_break($sformatf("window %0d was passed but did not close", seq));
      order_owed_valid = 1'b0;
    end else if (seq == order_next) begin
      if (ended == END_CLOSED && order_owed_valid) begin
        order_break($sformatf("closed window %0d passed closed window %0d", seq, order_owed));
        order_owed_valid = 1'b0;
      end
      if (order_owed_valid) order_passes++;
      order_next = seq + 1'b1;
    end else if (seq == SEQ_W'(order_next + 1) && ended == END_ABORTED && !order_owed_valid &&
                 window_end[order_next] == END_CLOSED) begin
      order_owed       = order_next;
      order_owed_valid = 1'b1;
      order_next       = seq + 1'b1;
      order_passes++;
    end else begin
      order_break($sformatf("verdict of window %0d where window %0d is next", seq,
                            order_owed_valid ? order_owed : order_next));
      order_owed_valid = 1'b0;
      order_next       = seq + 1'b1;
    end
  endfunction

  function automatic void order_end(input logic [SEQ_W-1:0] seq, input window_end_e ended);
    if (window_end[seq] != END_NONE)
      order_break($sformatf("window %0d ended again before its verdict", seq));
    window_end[seq] = ended;
  endfunction

  function automatic void order_step();
    if (rst_n !== 1'b1) begin
      order_clear();
      return;
    end
    if (qual_verdict.valid === 1'b1) order_verdict(qual_verdict.tag.seq);
    if (fe_bus.abort === 1'b1) order_end(fe_bus.tag.seq, END_ABORTED);
    if (fe_bus.pair === 1'b1 && fe_bus.last === 1'b1) order_end(fe_bus.tag.seq, END_CLOSED);
  endfunction

  initial order_clear();

  final $display("obs checker: %0d verdicts passed a closed window waiting at the join",
                 order_passes);

  // ---------------------------------------------------------------------------
  // Compare, one call per clock
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!cfg_known || cfg !== cfg_seen) begin
      send_config(cfg);
      cfg_seen  = cfg;
      cfg_known = 1'b1;
    end

    model_in = '{
        int'(seq_fe_look_en === 1'b1),
        int'(rst_n === 1'b1),
        int'(adc_valid === 1'b1),
        int'(ref_i),
        int'(ref_q),
        int'(obs_i),
        int'(obs_q),
        int'(tx_en === 1'b1),
        int'(seq_fe_win_en === 1'b1),
        int'(seq_fe_elem),
        int'(seq_fe_blank_start === 1'b1),
        int'(|dac_load),
        int'(solver_corr_release === 1'b1)
    };
    nsd_obs_cycle(NUM_ELEMENTS, model_in, model_out, model_sums);

    fe_pair        = model_out[0];
    fe_first       = model_out[1];
    fe_last        = model_out[2];
    fe_clip        = model_out[3];
    fe_rail_hit    = model_out[4];
    fe_abort       = model_out[5];
    fe_abort_cause = model_out[6];
    fe_tag         = model_out[7];
    fe_x_re        = model_out[8];
    fe_x_im        = model_out[9];
    fe_y_re        = model_out[10];
    fe_y_im        = model_out[11];
    fe_x_pow       = model_out[12];
    fe_y_pow       = model_out[13];
    fe_service     = model_out[14];
    tail_valid     = model_out[15];
    tail_ok        = model_out[16];
    tail_halt      = model_out[17];
    tail_tag       = model_out[18];
    v_valid        = model_out[19];
    v_accept       = model_out[20];
    v_cause        = model_out[21];
    v_mask         = model_out[22];
    v_tag          = model_out[23];
    v_block_step   = model_out[24];
    s_tag          = model_out[25];
    s_pwr_x        = model_out[26];
    s_pwr_y        = model_out[27];
    s_peak_x       = model_out[28];
    s_clip0        = model_out[29];
    s_clip1        = model_out[30];
    s_clip2        = model_out[31];
    s_clip3        = model_out[32];
    s_clip_pair    = model_out[33];
    s_occ_count    = model_out[34];
    s_gain_dev     = model_out[35];
    s_block_dev    = model_out[36];
    c_valid        = model_out[37];
    c_overrun      = model_out[38];
    c_tag          = model_out[39];
    c_phi_sat      = model_out[40];
    c_phi_low      = model_out[41];
    b_fe           = model_out[42];
    b_qual         = model_out[43];
    b_corr         = model_out[44];
    st_dc_ref_i    = model_out[45];
    st_dc_ref_q    = model_out[46];
    st_dc_obs_i    = model_out[47];
    st_dc_obs_q    = model_out[48];
    st_open        = model_out[49];
    st_tail        = model_out[50];
    st_next_seq    = model_out[51];
    n_valid        = model_out[52];
    n_tag          = model_out[53];
    fe_phi_margin  = model_out[54];
    foreach (st_phi_store[elem]) st_phi_store[elem] = model_out[MODEL_PHI_STORE+elem];
    n_a            = model_sums[0];
    n_b_re         = model_sums[1];
    n_b_im         = model_sums[2];
    n_c            = model_sums[3];
    n_c1_re        = model_sums[4];
    n_c1_im        = model_sums[5];
    n_c2_re        = model_sums[6];
    n_c2_im        = model_sums[7];
    n_py           = model_sums[8];

    // From a random initial state a reset that is low from time zero has no
    // edge, so the flops clear only at the first clock. Compare from then on.
    if (cycle != 0) begin
      compare();
      order_step();
    end

    // Scoreboard
    if (v_valid != 0) begin
      automatic win_tag_t verdict_tag = model_tag(v_tag);
      if (obs_last_verdict_cycle >= 0 &&
          longint'(cycle) - obs_last_verdict_cycle == longint'(1) << verdict_tag.log2n) begin
        obs_back_to_back++;
      end
      obs_last_verdict_cycle = longint'(cycle);
      obs_cause_by_seq[verdict_tag.seq] = v_cause;
      obs_last_accept = v_accept;
      obs_last_cause = v_cause;
      obs_last_mask = v_mask;
      obs_last_tag = v_tag;
      obs_verdicts++;
      obs_last_seq = int'(verdict_tag.seq);
      if (v_accept != 0) obs_accepts++;
      obs_cause_count[v_cause]++;
      if (v_mask == (1 << v_cause)) obs_only_count[v_cause]++;
    end
    if (c_valid != 0 && c_overrun != 0) obs_overruns++;
    if (c_valid != 0 && c_overrun == 0) obs_snapshots++;

    cycle++;
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Bins count in the coverage data, one per value
  covergroup verdict_cg @(posedge clk iff (rst_n === 1'b1 && qual_verdict.valid === 1'b1));
    cause: coverpoint qual_verdict.cause {bins value[] = {[CAUSE_NONE : CAUSE_BLOCK_LEVEL]};}
    alone : coverpoint qual_verdict.cause iff (qual_verdict.cause_mask == cause_mask_t'(1) << qual_verdict.cause) {
      bins value[] = {[CAUSE_ABORT : CAUSE_BLOCK_LEVEL]};
    }
    block_step: coverpoint qual_verdict.block_step iff (qual_verdict.accept) {bins set = {1};}
    phi_shift: coverpoint qual_verdict.tag.phi_shift {bins value[] = {[0 : 9], 15};}
    element: coverpoint qual_verdict.tag.elem {bins value[] = {[0 : NUM_ELEMENTS - 1]};}
    length: coverpoint qual_verdict.tag.log2n {
      bins n16 = {4}; bins n32 = {5}; bins n1k = {10}; bins n2k = {11}; bins n16k = {14};
    }
  endgroup

  covergroup rail_cg @(posedge clk iff (rst_n === 1'b1 && fe_bus.pair === 1'b1));
    ref_i: coverpoint fe_bus.rail_hit[RAIL_REF_I] {bins hit = {1};}
    ref_q: coverpoint fe_bus.rail_hit[RAIL_REF_Q] {bins hit = {1};}
    obs_i: coverpoint fe_bus.rail_hit[RAIL_OBS_I] {bins hit = {1};}
    obs_q: coverpoint fe_bus.rail_hit[RAIL_OBS_Q] {bins hit = {1};}
  endgroup

  verdict_cg verdict_cover = new();
  rail_cg    rail_cover = new();

  several_causes :
  cover property (@(posedge clk) disable iff (!rst_n) qual_verdict.valid && $countones(
      qual_verdict.cause_mask
  ) > 1);

  windows_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.last ##1 fe_bus.first);

  clipped_first_pair :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.first && fe_bus.clip);

  abort_after_one_pair :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.first ##1 fe_bus.abort);

  halt_of_open_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    fe_bus.abort && fe_bus.abort_cause == CAUSE_HALT);

  tail_with_last_pair :
  cover property (@(posedge clk) disable iff (!rst_n) fe_tail.valid && fe_bus.last);

  tail_with_abort :
  cover property (@(posedge clk) disable iff (!rst_n) fe_tail.valid && fe_bus.abort);

  tail_halted :
  cover property (@(posedge clk) disable iff (!rst_n) fe_tail.valid && fe_tail.halt);

  tail_rejected :
  cover property (@(posedge clk) disable iff (!rst_n)
    fe_tail.valid && !fe_tail.ok && !fe_tail.halt);

  service_outside_window :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.service && !fe_bus.pair);

  halt_in_service :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.service && fe_bus.abort);

  phi_saturated_close :
  cover property (@(posedge clk) disable iff (!rst_n) corr_close.valid && corr_close.phi_sat);

  overrun_close :
  cover property (@(posedge clk) disable iff (!rst_n) corr_close.valid && corr_close.overrun);

  release_and_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
    corr_close.valid && !corr_close.overrun && $past(
      corr_snap_valid
  ));

  reset_in_open_window :
  cover property (@(posedge clk) $past(fe_status.window_open) && !rst_n);

  window_16 :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.first && fe_bus.tag.log2n == 5'd4);

  window_1k :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.first && fe_bus.tag.log2n == 5'd10);

  window_16k :
  cover property (@(posedge clk) disable iff (!rst_n) fe_bus.first && fe_bus.tag.log2n == 5'd14);

  dc_estimate_moved :
  cover property (@(posedge clk) disable iff (!rst_n) fe_status.dc_est_obs_q != $past(
      fe_status.dc_est_obs_q
  ));

endmodule

bind nsd_core nsd_obs_checker #(
    .NUM_ELEMENTS(NUM_ELEMENTS),
    .LOG2N_LOW   (LOG2N_LOW)
) u_obs_checker (
    .clk                (clk),
    .rst_n              (rst_n_sync),
    .adc_valid          (adc_valid),
    .ref_i              (ref_i),
    .ref_q              (ref_q),
    .obs_i              (obs_i),
    .obs_q              (obs_q),
    .tx_en              (tx_en),
    .dac_load           (dac_load),
    .cfg                (regs_cfg),
    .seq_fe_win_en      (seq_fe_win_en),
    .seq_fe_elem        (seq_fe_elem),
    .seq_fe_blank_start (seq_fe_blank_start),
    .seq_fe_look_en     (seq_fe_look_en),
    .fe_bus             (fe_bus),
    .fe_tail            (fe_tail),
    .fe_status          (fe_status),
    .fe_seq_busy        (fe_seq_busy),
    .fe_regs_open       (fe_regs_open),
    .qual_seq_busy      (qual_seq_busy),
    .corr_seq_busy      (corr_seq_busy),
    .qual_verdict       (qual_verdict),
    .qual_stats         (qual_stats),
    .corr_close         (corr_close),
    .corr_snap_valid    (corr_snap_valid),
    .corr_snap          (corr_snap),
    .solver_corr_release(solver_corr_release)
);
