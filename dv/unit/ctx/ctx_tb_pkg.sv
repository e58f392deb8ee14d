// Spec arithmetic shared by the event-lane testbench model and its stand-in blocks.
package ctx_tb_pkg;

  import atr_pkg::*;

  // PER-EVENT FILTER RESULT
  typedef struct packed {
    rtt_state_t state;
    logic       epoch;
    logic       ecn_seen;
  } rtt_result_t;


  // STAND-IN RATE PATH
  // Not the control law: simple counting arithmetic, so a lost or doubled update shows in the
  // published window and gap.
  localparam logic [GapWidth-1:0] CreateGap = 32'h4000_0000;

  typedef struct packed {
    logic [CwndWidth-1:0]               cwnd;
    inv_t                               inv_srtt;
    logic [MaxPaths-1:0][RateWidth-1:0] rate;
    logic [GapWidth-1:0]                gap;
  } standin_state_t;

  function automatic standin_state_t standin_step(
      ccu_kind_e kind, logic [PathWidth-1:0] path, logic [3:0] npaths, logic [SrttWidth-1:0] srtt,
      logic [CwndWidth-1:0] wnd_init, standin_state_t state);
    unique case (kind)
      CcuUpdate, CcuEpoch: begin
        state.cwnd = state.cwnd + ((kind == CcuEpoch) ? CwndWidth'(256) : CwndWidth'(1));
        state.rate[path] = RateWidth'(state.cwnd);
        state.gap = state.gap - 1;
      end
      CcuCreate: begin
        state.cwnd = wnd_init;
        state.rate[path] = ({1'b0, path} < npaths) ? RateWidth'(state.cwnd) : '0;
        state.gap = (path == 0) ? CreateGap : state.gap - 1;
      end
      CcuModify: begin
        state.gap = (state.gap > 1) ? state.gap >> 1 : 32'd1;
      end
      default: begin
      end
    endcase
    state.inv_srtt.mant = srtt[15:0];
    state.inv_srtt.exp  = srtt[21:16];
    return state;
  endfunction

endpackage
