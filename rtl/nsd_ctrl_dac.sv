// =============================================================================
// nsd_ctrl_dac.sv
// DAC output stage, load tracking and stale test
// =============================================================================

module nsd_ctrl_dac
  import nsd_pkg::*;
#(
    parameter int NUM_ELEMENTS = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ELEMENTS-1:0][CODE_W-1:0] bank_dac_code_i,
    input logic [NUM_ELEMENTS-1:0][CODE_W-1:0] bank_dac_code_q,
    input logic [NUM_ELEMENTS-1:0]             bank_dac_force,
    input logic [NUM_ELEMENTS-1:0]             bank_dac_restore_set,
    input logic [NUM_ELEMENTS-1:0]             bank_dac_restore_clear,
    input logic [NUM_ELEMENTS-1:0]             bank_dac_centre_set,
    input logic [NUM_ELEMENTS-1:0]             bank_dac_centre_clear,
    input logic [NUM_ELEMENTS-1:0]             seq_ctrl_grant,
    input logic [       SEQ_W-1:0]             fe_next_seq,
    input logic [       SEQ_W-1:0]             result_dac_seq,

    output logic [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_i,
    output logic [NUM_ELEMENTS-1:0][     CODE_W-1:0] dac_q,
    output logic [NUM_ELEMENTS-1:0]                  dac_load,
    output logic [NUM_ELEMENTS-1:0][EVENT_CNT_W-1:0] dac_load_count,
    output logic [NUM_ELEMENTS-1:0]                  dac_bank_pending,
    output logic [NUM_ELEMENTS-1:0]                  dac_bank_restore,
    output logic [NUM_ELEMENTS-1:0]                  dac_bank_load,
    output logic [NUM_ELEMENTS-1:0]                  dac_bank_stale,
    output logic [NUM_ELEMENTS-1:0]                  dac_bank_centre_wait,
    output logic [NUM_ELEMENTS-1:0]                  dac_bank_centre_done
);

  localparam logic [CODE_W-1:0] CODE_MID = CODE_W'(2 ** (CODE_W - 1));
  localparam int SEQ_CHECK_WINDOWS = 127;

  for (genvar e = 0; e < NUM_ELEMENTS; e++) begin : g_elem

    // -------------------------------------------------------------------------
    // Pending load
    // -------------------------------------------------------------------------
    logic force_load_q;
    logic restore_q;
    logic load_fire;

    assign dac_bank_pending[e] = force_load_q
                               || bank_dac_code_i[e] != dac_i[e]
                               || bank_dac_code_q[e] != dac_q[e];
    assign dac_bank_restore[e] = dac_bank_pending[e] && restore_q;
    assign load_fire = seq_ctrl_grant[e] && dac_bank_pending[e];
    assign dac_bank_load[e] = load_fire;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        force_load_q <= 1'b0;
      end else if (bank_dac_force[e]) begin
        force_load_q <= 1'b1;
      end else if (load_fire) begin
        force_load_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restore_q <= 1'b0;
      end else if (bank_dac_restore_set[e]) begin
        restore_q <= 1'b1;
      end else if (load_fire || bank_dac_restore_clear[e]) begin
        restore_q <= 1'b0;
      end
    end

    // -------------------------------------------------------------------------
    // Identification centre awaiting its load
    // -------------------------------------------------------------------------
    // The wait ends at the load whichever element is observed, so it is kept
    // here and not in the bank.
    logic centre_wait_q;
    logic centre_done_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        centre_wait_q <= 1'b0;
      end else if (bank_dac_centre_clear[e] || load_fire) begin
        centre_wait_q <= 1'b0;
      end else if (bank_dac_centre_set[e]) begin
        centre_wait_q <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        centre_done_q <= 1'b0;
      end else begin
        centre_done_q <= (centre_wait_q || bank_dac_centre_set[e]) && load_fire
                      && !bank_dac_centre_clear[e];
      end
    end

    assign dac_bank_centre_wait[e] = centre_wait_q;
    assign dac_bank_centre_done[e] = centre_done_q;

    // -------------------------------------------------------------------------
    // DAC registers and load count
    // -------------------------------------------------------------------------
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dac_i[e] <= CODE_MID;
        dac_q[e] <= CODE_MID;
      end else if (load_fire) begin
        dac_i[e] <= bank_dac_code_i[e];
        dac_q[e] <= bank_dac_code_q[e];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dac_load[e] <= 1'b0;
      end else begin
        dac_load[e] <= load_fire;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dac_load_count[e] <= '0;
      end else if (load_fire) begin
        dac_load_count[e] <= dac_load_count[e] + 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // Stale test on sequence numbers
    // -------------------------------------------------------------------------
    // Armed for 127 windows, which outlast the latest result of a window opened
    // before the load and stay below 128, where a wrapped number would look older.
    logic [SEQ_W-1:0] load_seq_q;
    logic             seq_check_q;
    logic [SEQ_W-1:0] opened_since;
    logic [SEQ_W-1:0] result_age;

    assign opened_since = fe_next_seq - load_seq_q;
    assign result_age   = result_dac_seq - load_seq_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_seq_q <= '0;
      end else if (load_fire) begin
        load_seq_q <= fe_next_seq;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_check_q <= 1'b0;
      end else if (load_fire) begin
        seq_check_q <= 1'b1;
      end else if (opened_since >= SEQ_W'(unsigned'(SEQ_CHECK_WINDOWS))) begin
        seq_check_q <= 1'b0;
      end
    end

    assign dac_bank_stale[e] = dac_bank_pending[e] || (seq_check_q && result_age[SEQ_W-1]);

  end

endmodule
