// =============================================================================
// nsd_solver_control.sv
// Solver state machine and product issue counter
// =============================================================================

module nsd_solver_control
  import nsd_solver_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start_window,
    input logic start_job,
    input logic gram_zero,
    input logic op_last,
    input logic pass_finished,
    input logic singular,
    input logic jac_ill,
    input logic div_done,
    input logic solved,

    output state_e               state,
    output pass_e                pass,
    output group_e               group,
    output div_e                 div_kind,
    output logic   [INDEX_W-1:0] index,
    output logic                 issue_done
);

  state_e               state_q;
  pass_e                pass_q;
  group_e               group_q;
  div_e                 div_kind_q;
  logic   [INDEX_W-1:0] index_q;
  logic                 issue_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      pass_q       <= PASS_W1;
      group_q      <= GROUP_DET;
      div_kind_q   <= DIV_RHO2;
      index_q      <= '0;
      issue_done_q <= 1'b0;
    end else begin
      if ((state_q == ST_PASS) && !issue_done_q) begin
        index_q      <= index_q + INDEX_W'(unsigned'(1));
        issue_done_q <= op_last;
      end

      case (state_q)
        ST_IDLE: begin
          if (start_job) begin
            state_q <= ST_GROUP_LENGTH;
            group_q <= GROUP_JAC;
          end else if (start_window) begin
            state_q <= ST_W_LENGTH;
          end
        end
        ST_W_LENGTH:     state_q <= ST_W_EXPONENT;
        ST_W_EXPONENT:   state_q <= ST_W_MANTISSA;
        ST_W_MANTISSA: begin
          if (gram_zero) begin
            state_q <= ST_RESULT;
          end else begin
            state_q      <= ST_PASS;
            pass_q       <= PASS_W1;
            index_q      <= '0;
            issue_done_q <= 1'b0;
          end
        end
        ST_PASS: begin
          if (pass_finished) begin
            case (pass_q)
              PASS_W1: state_q <= ST_W_DET_TEST;
              PASS_W2: state_q <= ST_W_TEST;
              PASS_J1: state_q <= ST_J_TEST;
              PASS_J2: begin
                state_q <= ST_GROUP_LENGTH;
                group_q <= GROUP_KINV;
              end
              default: state_q <= ST_IDLE;
            endcase
          end
        end
        ST_W_DET_TEST: begin
          if (singular) begin
            state_q <= ST_RESULT;
          end else begin
            state_q <= ST_GROUP_LENGTH;
            group_q <= GROUP_DET;
          end
        end
        ST_GROUP_LENGTH: state_q <= ST_GROUP_SHIFT;
        ST_GROUP_SHIFT: begin
          case (group_q)
            GROUP_DET: begin
              state_q <= ST_GROUP_LENGTH;
              group_q <= GROUP_NUM_DEN;
            end
            GROUP_NUM_DEN: begin
              state_q <= ST_GROUP_LENGTH;
              group_q <= GROUP_NUM_ALONE;
            end
            GROUP_NUM_ALONE: begin
              state_q      <= ST_PASS;
              pass_q       <= PASS_W2;
              index_q      <= '0;
              issue_done_q <= 1'b0;
            end
            GROUP_JAC: begin
              state_q      <= ST_PASS;
              pass_q       <= PASS_J1;
              index_q      <= '0;
              issue_done_q <= 1'b0;
            end
            GROUP_JAC_DET: begin
              state_q    <= ST_DIV_PREPARE;
              div_kind_q <= DIV_RECIP;
            end
            GROUP_KINV: state_q <= ST_J_EXPONENT;
            default: state_q <= ST_IDLE;
          endcase
        end
        ST_W_TEST:       state_q <= ST_W_JUDGE;
        ST_W_JUDGE: begin
          state_q    <= ST_DIV_PREPARE;
          div_kind_q <= DIV_RHO2;
        end
        ST_DIV_PREPARE:  state_q <= ST_DIV_CHECK;
        ST_DIV_CHECK:    state_q <= ST_DIV_WAIT;
        ST_DIV_WAIT: begin
          if (div_done) begin
            state_q <= ST_DIV_FINISH;
          end
        end
        ST_DIV_FINISH: begin
          case (div_kind_q)
            DIV_RHO2: begin
              state_q    <= ST_DIV_PREPARE;
              div_kind_q <= DIV_RESID;
            end
            DIV_RESID: begin
              state_q    <= solved ? ST_DIV_PREPARE : ST_RESULT;
              div_kind_q <= DIV_R3_RE;
            end
            DIV_R3_RE: begin
              state_q    <= ST_DIV_PREPARE;
              div_kind_q <= DIV_R3_IM;
            end
            DIV_R3_IM: state_q <= ST_RESULT;
            DIV_RECIP: begin
              state_q      <= ST_PASS;
              pass_q       <= PASS_J2;
              index_q      <= '0;
              issue_done_q <= 1'b0;
            end
            default:   state_q <= ST_IDLE;
          endcase
        end
        ST_J_TEST: begin
          if (jac_ill) begin
            state_q <= ST_RESULT;
          end else begin
            state_q <= ST_GROUP_LENGTH;
            group_q <= GROUP_JAC_DET;
          end
        end
        ST_J_EXPONENT:   state_q <= ST_RESULT;
        ST_RESULT:       state_q <= ST_IDLE;
        default:         state_q <= ST_IDLE;
      endcase
    end
  end

  assign state      = state_q;
  assign pass       = pass_q;
  assign group      = group_q;
  assign div_kind   = div_kind_q;
  assign index      = index_q;
  assign issue_done = issue_done_q;

endmodule
