// ID state, residency and write-back count tables of the spill unit, one read copy per reader.
`include "atr_assert.svh"

module atr_spill_tables
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // init sweep writes 0 over every row
    input logic                 sweep_i,
    input logic [SlotWidth-1:0] sweep_index_i,

    // event stream copy
    input  logic                         ev_re_i,
    input  logic       [FlowIdWidth-1:0] ev_flow_i,
    output logic       [  IdRowBits-1:0] ev_id_rdata_o,
    output spill_res_t                   ev_res_rdata_o,

    // doorbell stream copy
    input  logic                         db_re_i,
    input  logic       [FlowIdWidth-1:0] db_flow_i,
    output logic       [  IdRowBits-1:0] db_id_rdata_o,
    output spill_res_t                   db_res_rdata_o,

    // sequencer copy, read and written at the job's flow
    input  logic                         ctl_re_i,
    input  logic       [FlowIdWidth-1:0] job_flow_i,
    output logic       [  IdRowBits-1:0] ctl_id_rdata_o,
    output spill_res_t                   ctl_res_rdata_o,
    output logic       [           31:0] wbc_rdata_o,
    output logic       [   GenWidth-1:0] gen_rdata_o,
    input  logic                         id_we_i,
    input  logic       [  IdRowBits-1:0] id_wdata_i,
    input  logic                         res_we_i,
    input  spill_res_t                   res_wdata_i,
    input  logic                         wbc_we_i,
    input  logic       [           31:0] wbc_wdata_i,
    input  logic       [   GenWidth-1:0] gen_wdata_i,

    output logic [SlotWidth-1:0] res_waddr_o
);

  localparam int unsigned IdRows = 1 << IdRowWidth;
  localparam int unsigned ResWidth = $bits(spill_res_t);

  // WRITE PORT
  // Only the sweep and the control sequencer write the tables, and every copy takes the same
  // writes.
  logic                        id_we;
  logic       [IdRowWidth-1:0] id_waddr_q;
  logic       [ IdRowBits-1:0] id_wdata;
  logic                        res_we;
  logic       [ SlotWidth-1:0] res_waddr_q;
  spill_res_t                  res_wdata;

  assign id_we     = sweep_i || id_we_i;
  assign id_wdata  = id_wdata_i;
  assign res_we    = sweep_i || res_we_i;
  assign res_wdata = res_wdata_i;

  // Each write address bit drives the macros of three copies, so it comes straight from a
  // register. The sequencer writes two cycles after it picks a job at the earliest, and the
  // register has taken the job's flow by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_waddr_q  <= '0;
      res_waddr_q <= '0;
    end else if (sweep_i) begin
      id_waddr_q  <= IdRowWidth'(sweep_index_i + 1'b1);
      res_waddr_q <= sweep_index_i + 1'b1;
    end else begin
      id_waddr_q  <= id_row(job_flow_i);
      res_waddr_q <= slot_of(job_flow_i);
    end
  end

  assign res_waddr_o = res_waddr_q;

  // ID STATE COPIES
  atr_sram_1r1w #(
      .DEPTH      (IdRows),
      .WIDTH      (IdRowBits),
      .WRITE_FIRST(1'b1)
  ) u_id_ev (
      .clk_i  (clk_i),
      .re_i   (ev_re_i),
      .raddr_i(id_row(ev_flow_i)),
      .rdata_o(ev_id_rdata_o),
      .we_i   (id_we),
      .waddr_i(id_waddr_q),
      .wdata_i(id_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (IdRows),
      .WIDTH      (IdRowBits),
      .WRITE_FIRST(1'b1)
  ) u_id_db (
      .clk_i  (clk_i),
      .re_i   (db_re_i),
      .raddr_i(id_row(db_flow_i)),
      .rdata_o(db_id_rdata_o),
      .we_i   (id_we),
      .waddr_i(id_waddr_q),
      .wdata_i(id_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (IdRows),
      .WIDTH      (IdRowBits),
      .WRITE_FIRST(1'b1)
  ) u_id_ctl (
      .clk_i  (clk_i),
      .re_i   (ctl_re_i),
      .raddr_i(id_row(job_flow_i)),
      .rdata_o(ctl_id_rdata_o),
      .we_i   (id_we),
      .waddr_i(id_waddr_q),
      .wdata_i(id_wdata)
  );

  // RESIDENCY COPIES
  atr_sram_1r1w #(
      .DEPTH      (SpillSlots),
      .WIDTH      (ResWidth),
      .WRITE_FIRST(1'b1)
  ) u_res_ev (
      .clk_i  (clk_i),
      .re_i   (ev_re_i),
      .raddr_i(slot_of(ev_flow_i)),
      .rdata_o(ev_res_rdata_o),
      .we_i   (res_we),
      .waddr_i(res_waddr_q),
      .wdata_i(res_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (SpillSlots),
      .WIDTH      (ResWidth),
      .WRITE_FIRST(1'b1)
  ) u_res_db (
      .clk_i  (clk_i),
      .re_i   (db_re_i),
      .raddr_i(slot_of(db_flow_i)),
      .rdata_o(db_res_rdata_o),
      .we_i   (res_we),
      .waddr_i(res_waddr_q),
      .wdata_i(res_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (SpillSlots),
      .WIDTH      (ResWidth),
      .WRITE_FIRST(1'b1)
  ) u_res_ctl (
      .clk_i  (clk_i),
      .re_i   (ctl_re_i),
      .raddr_i(slot_of(job_flow_i)),
      .rdata_o(ctl_res_rdata_o),
      .we_i   (res_we),
      .waddr_i(res_waddr_q),
      .wdata_i(res_wdata)
  );

  // GENERATION AND WRITE-BACKS SINCE CREATE OF EACH SLOT'S FLOW
  atr_sram_1r1w #(
      .DEPTH(SpillSlots),
      .WIDTH(GenWidth + 32)
  ) u_writebacks (
      .clk_i  (clk_i),
      .re_i   (ctl_re_i),
      .raddr_i(slot_of(job_flow_i)),
      .rdata_o({gen_rdata_o, wbc_rdata_o}),
      .we_i   (wbc_we_i),
      .waddr_i(slot_of(job_flow_i)),
      .wdata_i({gen_wdata_i, wbc_wdata_i})
  );

  // CHECKS
  `ATR_ASSERT(SweepWriteData_A, sweep_i |-> id_wdata_i == '0 && res_wdata_i == '0)
  `ATR_ASSERT(SweepWriteAddr_A,
              sweep_i |-> id_waddr_q == IdRowWidth'(sweep_index_i) && res_waddr_q == sweep_index_i)
  `ATR_ASSERT(IdWriteAddr_A, id_we_i |-> id_waddr_q == id_row(job_flow_i))
  `ATR_ASSERT(ResWriteAddr_A, res_we_i |-> res_waddr_q == slot_of(job_flow_i))

endmodule
