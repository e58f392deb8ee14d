// Read stage of the event lane: read decision, context banks with their write buffers, and the
// merge of each op's rows with the ops in flight.
`include "atr_assert.svh"

module atr_ctx_read
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 1,
    parameter int unsigned Positions = 15,
    parameter int unsigned SweepWidth = 13,
    localparam int unsigned Groups = Paths + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      stall_i,
    input  logic                                      init_i,
    input  logic      [SweepWidth-1:0]                sweep_i,
    // op in the issue register and its row matches
    input  stage_t                                    iss_i,
    input  logic                                      iss_go_i,
    input  logic                                      iss_flow_busy_i,
    input  logic                                      iss_path_busy_i,
    input  logic                                      iss_pub_flow_i,
    input  logic                                      iss_pub_path_i,
    output logic                                      hold_o,
    // rows of the ops from modify A to publish and the merge selects
    input  image_t                                    pos_img_i      [  Positions],
    input  logic      [    Groups-1:0][Positions-1:0] flow_sel_i,
    input  logic      [ Positions-1:0]                path_sel_i,
    input  logic      [ Positions-1:0]                prof_sel_i,
    // write-back of the publishing op
    input  stage_t                                    pub_i,
    input  image_t                                    pub_img_i,
    input  logic                                      flow_write_i,
    input  logic                                      path_write_i,
    // restored rows of an install
    input  flow_row_t                                 inst_flow_i,
    input  path_row_t                                 inst_path_i,
    input  granted_t                                  gr_rdata_i     [      Paths],
    input  profile_t                                  profile_i      [NumProfiles],
    // the op in the read register and its rows
    output stage_t                                    rd_o,
    output image_t                                    merged_o,
    output granted_t                                  rd_gr_o        [      Paths],
    output granted_t                                  rd_own_o,
    output profile_t                                  rd_profile_o
);

  localparam int unsigned FlowSlotWidth = $clog2(Flows);
  localparam int unsigned BankRows = Flows / NumBanks;
  localparam int unsigned RowWidth = FlowSlotWidth - 2;
  localparam int unsigned PathRows = BankRows * Paths;
  localparam int unsigned PathRowWidth = $clog2(PathRows);
  localparam int unsigned PathSelWidth = (Paths > 1) ? $clog2(Paths) : 1;

  // STORED FLOW ROW
  typedef struct packed {
    flow_common_t           common;
    flow_path_t [Paths-1:0] path;
  } flow_store_t;

  function automatic flow_store_t flow_pack(flow_row_t row);
    flow_store_t result;
    result.common = flow_common(row);
    for (int unsigned p = 0; p < Paths; p++) begin
      result.path[p] = flow_path(row, p);
    end
    return result;
  endfunction

  function automatic flow_row_t flow_unpack(flow_store_t stored);
    flow_row_t result;
    result = flow_from_common(stored.common);
    for (int unsigned p = 0; p < Paths; p++) begin
      result = flow_put_path(result, p, stored.path[p]);
    end
    return result;
  endfunction

  // ROW INDEX
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [RowWidth-1:0] flow_index(stage_t s);
    return s.op.flow[FlowSlotWidth-1:2];
  endfunction

  function automatic logic [PathRowWidth-1:0] path_index(stage_t s);
    return PathRowWidth'(PathRowWidth'(flow_index(s)) * PathRowWidth'(Paths)) +
        PathRowWidth'(s.op.path);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // READ REGISTERS
  stage_t                   rd_q;
  image_t                   rd_base_q;
  logic                     rd_flow_base_q;
  logic                     rd_path_base_q;
  logic                     rd_flow_read_q;
  logic                     rd_path_read_q;
  logic                     rd_fresh_q;
  granted_t                 rd_gr_q        [   Paths];

  // READ DECISION
  // A row is read from the SRAM unless an older op on it is in flight, it waits in the write
  // buffer or it is published this cycle. A read of a bank whose buffer is full is held.
  logic      [NumBanks-1:0] flow_hit;
  logic      [NumBanks-1:0] path_hit;
  logic      [NumBanks-1:0] flow_full;
  logic      [NumBanks-1:0] path_full;
  flow_row_t                flow_hit_data  [NumBanks];
  path_row_t                path_hit_data  [NumBanks];
  flow_row_t                flow_rdata     [NumBanks];
  path_row_t                path_rdata     [NumBanks];
  logic                     need_flow_read;
  logic                     need_path_read;
  logic                     iss_install;

  assign iss_install = iss_i.valid && (iss_i.op.spill == SpillInstall);
  assign need_flow_read = iss_i.valid && iss_i.ctx && !iss_install && !iss_flow_busy_i && !iss_pub_flow_i &&
      !flow_hit[iss_i.bank];
  assign need_path_read = iss_i.valid && iss_i.ctx && !iss_install && !iss_path_busy_i && !iss_pub_path_i &&
      !path_hit[iss_i.bank];
  assign hold_o = iss_i.valid && ((need_flow_read && flow_full[iss_i.bank]) || (need_path_read && path_full[iss_i.bank]));

  // BANKS
  logic [NumBanks-1:0] flow_read_bank;
  logic [NumBanks-1:0] path_read_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    flow_store_t                         flow_hit_bits;
    flow_store_t                         flow_rdata_bits;
    logic        [$bits(path_row_t)-1:0] path_hit_bits;
    logic        [$bits(path_row_t)-1:0] path_rdata_bits;

    assign flow_read_bank[b] = iss_go_i && need_flow_read && (iss_i.bank == 2'(b));
    assign path_read_bank[b] = iss_go_i && need_path_read && (iss_i.bank == 2'(b));

    atr_ctx_wb #(
        .Depth  (BankRows),
        .Width  ($bits(flow_store_t)),
        .Entries(WbEntries)
    ) u_flow (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (init_i && (32'(sweep_i) < BankRows)),
        .init_index_i (RowWidth'(sweep_i)),
        .read_i       (flow_read_bank[b]),
        .index_i      (flow_index(iss_i)),
        .hit_o        (flow_hit[b]),
        .hit_data_o   (flow_hit_bits),
        .rdata_o      (flow_rdata_bits),
        .write_i      (flow_write_i && (pub_i.bank == 2'(b))),
        .write_index_i(flow_index(pub_i)),
        .write_data_i (flow_pack(pub_img_i.flow)),
        .full_o       (flow_full[b])
    );

    atr_ctx_wb #(
        .Depth  (PathRows),
        .Width  ($bits(path_row_t)),
        .Entries(WbEntries)
    ) u_path (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (init_i && (32'(sweep_i) < PathRows)),
        .init_index_i (PathRowWidth'(sweep_i)),
        .read_i       (path_read_bank[b]),
        .index_i      (path_index(iss_i)),
        .hit_o        (path_hit[b]),
        .hit_data_o   (path_hit_bits),
        .rdata_o      (path_rdata_bits),
        .write_i      (path_write_i && (pub_i.bank == 2'(b))),
        .write_index_i(path_index(pub_i)),
        .write_data_i (pub_img_i.path),
        .full_o       (path_full[b])
    );

    assign flow_hit_data[b] = flow_unpack(flow_hit_bits);
    assign flow_rdata[b]    = flow_unpack(flow_rdata_bits);
    assign path_hit_data[b] = path_row_t'(path_hit_bits);
    assign path_rdata[b]    = path_row_t'(path_rdata_bits);
  end

  // READ STAGE MERGE
  // The selects name the op in flight that holds the row (the publishing op first, else the
  // youngest), so the merge is one AND-OR level over the positions, the buffer copy and the SRAM.
  flow_row_t                    merged_flow       [Groups];
  logic                         merged_flow_found;
  logic                         merged_path_found;
  logic      [PathSelWidth-1:0] rd_path_sel_index;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      merged_flow[g] = '0;
      for (int unsigned i = 0; i < Positions; i++) begin
        merged_flow[g] |= pos_img_i[i].flow & {$bits(flow_row_t) {flow_sel_i[g][i]}};
      end
      if (flow_sel_i[g] == '0) begin
        merged_flow[g] = rd_flow_base_q ? rd_base_q.flow : flow_rdata[rd_q.bank];
      end
    end
    merged_o.flow = merged_flow[0];
    for (int unsigned p = 0; p < Paths; p++) begin
      merged_o.flow = flow_path_from(merged_o.flow, merged_flow[p+1], p);
    end
    merged_o.flow = flow_fit(merged_o.flow, Paths);
    merged_o.path = '0;
    for (int unsigned i = 0; i < Positions; i++) begin
      merged_o.path |= pos_img_i[i].path & {$bits(path_row_t) {path_sel_i[i]}};
    end
    merged_flow_found = 1'b1;
    merged_path_found = 1'b1;
    if (flow_sel_i[0] == '0 && !rd_flow_base_q) begin
      merged_flow_found = rd_fresh_q && rd_flow_read_q;
    end
    if (path_sel_i == '0) begin
      if (rd_path_base_q) begin
        merged_o.path = rd_base_q.path;
      end else begin
        merged_o.path     = path_rdata[rd_q.bank];
        merged_path_found = rd_fresh_q && rd_path_read_q;
      end
    end
  end

  assign rd_path_sel_index = (Paths > 1) ? PathSelWidth'(rd_q.op.path) : '0;
  assign rd_gr_o = rd_fresh_q ? gr_rdata_i : rd_gr_q;
  assign rd_own_o = rd_gr_o[rd_path_sel_index];

  // PROFILE SAMPLE
  // Taken from the youngest older op past modify A, else from the merged row.
  logic [ProfileWidth-1:0] rd_profile_index;
  logic [ProfileWidth-1:0] rd_profile_source;

  always_comb begin
    rd_profile_source = '0;
    for (int unsigned i = 1; i < Positions; i++) begin
      rd_profile_source |= pos_img_i[i].flow.profile & {ProfileWidth{prof_sel_i[i]}};
    end
    if (!profile_from_row(rd_q)) begin
      rd_profile_index = rd_q.op.cmd.profile;
    end else if (prof_sel_i != '0) begin
      rd_profile_index = rd_profile_source;
    end else begin
      rd_profile_index = merged_o.flow.profile;
    end
  end

  assign rd_profile_o = profile_i[rd_profile_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q           <= '0;
      rd_flow_base_q <= 1'b0;
      rd_path_base_q <= 1'b0;
      rd_flow_read_q <= 1'b0;
      rd_path_read_q <= 1'b0;
      rd_fresh_q     <= 1'b0;
    end else if (!stall_i) begin
      rd_q           <= iss_go_i ? iss_i : '0;
      rd_flow_base_q <= iss_install || iss_pub_flow_i || flow_hit[iss_i.bank];
      rd_path_base_q <= iss_install || iss_pub_path_i || path_hit[iss_i.bank];
      rd_flow_read_q <= need_flow_read;
      rd_path_read_q <= need_path_read;
      rd_fresh_q     <= iss_go_i;
    end else begin
      // The SRAM word is valid for one cycle only, so a stalled read keeps the merged row.
      rd_flow_base_q <= merged_flow_found;
      rd_path_base_q <= merged_path_found;
      rd_fresh_q     <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall_i) begin
      if (iss_install) begin
        rd_base_q.flow <= flow_fit(inst_flow_i, Paths);
        rd_base_q.path <= inst_path_i;
      end else begin
        rd_base_q.flow <= iss_pub_flow_i ? pub_img_i.flow : flow_hit_data[iss_i.bank];
        rd_base_q.path <= iss_pub_path_i ? pub_img_i.path : path_hit_data[iss_i.bank];
      end
    end else begin
      rd_base_q <= merged_o;
      rd_gr_q   <= rd_gr_o;
    end
  end

  assign rd_o = rd_q;

  // ASSERTIONS
  `ATR_ASSERT(OneFlowRead_A, $onehot0(flow_read_bank))
  `ATR_ASSERT(OnePathRead_A, $onehot0(path_read_bank))
  `ATR_ASSERT(RowFound_A, rd_q.valid && rd_q.ctx |-> merged_flow_found && merged_path_found)

  `ATR_STATIC_ASSERT(StoredRow_A, $bits(flow_store_t) + (MaxPaths - Paths) * $bits(flow_path_t)
                     == $bits(flow_row_t))

endmodule
