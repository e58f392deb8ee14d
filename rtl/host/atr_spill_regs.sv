// Registers of the spill unit at 0x0380 to 0x0394.
module atr_spill_regs
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                     reg_write_i,
    input  logic [AxilAddrWidth-1:0] reg_write_addr_i,
    input  logic [AxilDataWidth-1:0] reg_wdata_i,
    output logic                     reg_write_hit_o,
    input  logic [AxilAddrWidth-1:0] reg_read_addr_i,
    output logic                     reg_read_hit_o,
    output logic [AxilDataWidth-1:0] reg_rdata_o,

    output logic [AxiAddrWidth-1:RecordOffsetBits] base_o,
    output logic [                 RetryWidth-1:0] retry_o,

    // status
    input logic [   FetchIdxWidth:0] fetch_used_i,
    input logic [      WbIdxWidth:0] wb_used_i,
    input logic [ParkCountWidth-1:0] park_used_i,
    input logic [     FlowIdWidth:0] recorded_i,
    input logic [ AxilDataWidth-1:0] error_i,
    input logic [     FlowIdWidth:0] live_i
);

  logic [AxiAddrWidth-1:RecordOffsetBits] base_q;
  logic [                 RetryWidth-1:0] retry_q;
  logic                                   base_locked;
  logic                                   write_base_lo;
  logic                                   write_base_hi;
  logic                                   write_retry;

  assign base_locked = (live_i != '0) || (fetch_used_i != '0) || (wb_used_i != '0);
  assign write_base_lo = (reg_write_addr_i == RegSpillBaseLo) && !base_locked;
  assign write_base_hi = (reg_write_addr_i == RegSpillBaseHi) && !base_locked;
  assign write_retry = (reg_write_addr_i == RegSpillRetry);
  assign reg_write_hit_o = write_base_lo || write_base_hi || write_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      retry_q <= SpillRetryReset;
    end else if (reg_write_i) begin
      if (write_base_lo) begin
        base_q[31:RecordOffsetBits] <= reg_wdata_i[31:RecordOffsetBits];
      end
      if (write_base_hi) begin
        base_q[AxiAddrWidth-1:32] <= reg_wdata_i;
      end
      if (write_retry) begin
        retry_q <= reg_wdata_i[RetryWidth-1:0];
      end
    end
  end

  always_comb begin
    reg_read_hit_o = 1'b1;
    reg_rdata_o    = '0;
    case (reg_read_addr_i)
      RegSpillBaseLo: reg_rdata_o = {base_q[31:RecordOffsetBits], RecordOffsetBits'(0)};
      RegSpillBaseHi: reg_rdata_o = base_q[AxiAddrWidth-1:32];
      RegSpillRetry: reg_rdata_o = AxilDataWidth'(retry_q);
      RegSpillStatus: begin
        reg_rdata_o[4:0]   = fetch_used_i;
        reg_rdata_o[11:8]  = wb_used_i;
        reg_rdata_o[24:16] = park_used_i;
      end
      RegSpillRecorded: reg_rdata_o = AxilDataWidth'(recorded_i);
      RegSpillError: reg_rdata_o = error_i;
      default: reg_read_hit_o = 1'b0;
    endcase
  end

  assign base_o  = base_q;
  assign retry_o = retry_q;

endmodule
