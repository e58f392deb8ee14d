// AXI4 master to host memory, shared by the spill and event-ring sources.
`include "atr_assert.svh"

module atr_hmem
  import atr_pkg::*;
  import atr_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // write sources, source s uses AXI ID s
    input  logic        [WriteSources-1:0] wr_req_valid_i,
    output logic        [WriteSources-1:0] wr_req_ready_o,
    input  host_req_t                      wr_req_i       [WriteSources],
    input  logic        [WriteSources-1:0] wr_data_valid_i,
    output logic        [WriteSources-1:0] wr_data_ready_o,
    input  host_wbeat_t                    wr_data_i      [WriteSources],
    output logic        [WriteSources-1:0] wr_resp_valid_o,
    input  logic        [WriteSources-1:0] wr_resp_ready_i,
    output logic        [AxiRespWidth-1:0] wr_resp_o,

    // read source
    input  logic        rd_req_valid_i,
    output logic        rd_req_ready_o,
    input  host_req_t   rd_req_i,
    output logic        rd_data_valid_o,
    input  logic        rd_data_ready_i,
    output host_rbeat_t rd_data_o,

    // AXI4 master
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  AxiIdWidth-1:0] m_axi_awid_o,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [ AxiLenWidth-1:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [  AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [AxiRespWidth-1:0] m_axi_bresp_i,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [ AxiLenWidth-1:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [AxiRespWidth-1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i
);

  localparam int unsigned SourceIdxWidth = (WriteSources > 1) ? $clog2(WriteSources) : 1;
  localparam int unsigned CreditWidth = 3;  // address handshakes ahead of their last beat

  `ATR_STATIC_ASSERT(SourceIds_A, WriteSources <= (1 << AxiIdWidth))

  // WRITE ARBITRATION
  // A source is granted a whole burst: its address, then its beats up to the last, before
  // the arbiter looks at the sources again.
  logic                             busy_q;
  logic        [SourceIdxWidth-1:0] owner_q;
  logic        [   AxiLenWidth-1:0] len_q;
  logic        [   AxiLenWidth-1:0] beat_q;
  logic                             arb_valid;
  logic        [  WriteSources-1:0] arb_grant;
  logic        [SourceIdxWidth-1:0] arb_idx;
  logic                             aw_in_ready;
  logic                             aw_push;
  logic                             w_in_ready;
  logic                             w_push;
  logic                             data_active;
  logic        [SourceIdxWidth-1:0] data_owner;
  host_wbeat_t                      data_beat;
  logic        [   AxiLenWidth-1:0] beat_now;
  logic        [   AxiLenWidth-1:0] len_now;

  atr_rr_arb #(
      .N(WriteSources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (busy_q || !init_done_i ? '0 : wr_req_valid_i),
      .ready_i    (aw_in_ready),
      .valid_o    (arb_valid),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_idx)
  );

  assign aw_push = arb_valid && aw_in_ready;
  assign wr_req_ready_o = aw_push ? arb_grant : '0;

  assign data_active = busy_q || aw_push;
  assign data_owner = busy_q ? owner_q : arb_idx;
  assign data_beat = wr_data_i[data_owner];
  assign w_push = data_active && wr_data_valid_i[data_owner] && w_in_ready;

  always_comb begin
    wr_data_ready_o = '0;
    wr_data_ready_o[data_owner] = data_active && w_in_ready;
  end

  assign beat_now = busy_q ? beat_q : '0;
  assign len_now  = busy_q ? len_q : wr_req_i[arb_idx].len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      owner_q <= '0;
      len_q   <= '0;
      beat_q  <= '0;
    end else begin
      if (aw_push) begin
        owner_q <= arb_idx;
        len_q   <= wr_req_i[arb_idx].len;
      end
      if (w_push && data_beat.last) begin
        busy_q <= 1'b0;
        beat_q <= '0;
      end else if (w_push) begin
        busy_q <= 1'b1;
        beat_q <= beat_now + 1'b1;
      end else if (aw_push) begin
        busy_q <= 1'b1;
        beat_q <= '0;
      end
    end
  end

  // WRITE ADDRESS AND DATA
  host_req_t                     aw_out;
  host_wbeat_t                   w_out;
  logic                          aw_out_valid;
  logic                          w_out_valid;
  logic                          aw_fire;
  logic                          w_fire;
  logic                          aw_new;
  logic                          aw_seen_q;  // the address on the port is counted
  logic        [CreditWidth-1:0] credit_q;

  atr_skid #(
      .WIDTH($bits(host_req_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (wr_req_i[arb_idx]),
      .out_valid_o(aw_out_valid),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  atr_skid #(
      .WIDTH($bits(host_wbeat_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_push),
      .in_ready_o (w_in_ready),
      .in_data_i  (data_beat),
      .out_valid_o(w_out_valid),
      .out_ready_i(m_axi_wready_i && credit_q != '0),
      .out_data_o (w_out)
  );

  // The credit counts bursts whose address has been presented and whose last beat has not
  // been sent. It rises the cycle after an address first appears on the port, not at its
  // handshake, because a slave may wait for WVALID before it raises AWREADY.
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign aw_new  = aw_out_valid && !aw_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_seen_q <= 1'b0;
      credit_q  <= '0;
    end else begin
      aw_seen_q <= aw_out_valid && !aw_fire;
      if (aw_new && !(w_fire && w_out.last)) begin
        credit_q <= credit_q + 1'b1;
      end else if (!aw_new && w_fire && w_out.last) begin
        credit_q <= credit_q - 1'b1;
      end
    end
  end

  assign m_axi_awvalid_o = aw_out_valid;
  assign m_axi_awid_o    = aw_out.id;
  assign m_axi_awaddr_o  = aw_out.addr;
  assign m_axi_awlen_o   = aw_out.len;
  assign m_axi_awsize_o  = AxiSizeBeat;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_wvalid_o  = w_out_valid && credit_q != '0;
  assign m_axi_wdata_o   = w_out.data;
  assign m_axi_wstrb_o   = w_out.strb;
  assign m_axi_wlast_o   = w_out.last;

  // WRITE RESPONSES
  // Responses go back by ID. Each source takes its responses in order, and responses of
  // different IDs may pass each other.
  logic b_known;

  assign b_known = 32'(m_axi_bid_i) < WriteSources;

  always_comb begin
    wr_resp_valid_o = '0;
    if (b_known) begin
      wr_resp_valid_o[SourceIdxWidth'(m_axi_bid_i)] = m_axi_bvalid_i && init_done_i;
    end
  end

  assign wr_resp_o = m_axi_bresp_i;
  // Responses are taken only once the engine is out of reset and swept, so the master accepts
  // nothing while the logic behind it is in reset.
  assign m_axi_bready_o = init_done_i && (b_known ? wr_resp_ready_i[SourceIdxWidth'(m_axi_bid_i)]
                                                   : 1'b1);

  // READ ADDRESS AND DATA
  host_req_t ar_out;
  logic      ar_in_ready;
  logic      ar_out_valid;

  atr_skid #(
      .WIDTH($bits(host_req_t))
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_req_valid_i && init_done_i),
      .in_ready_o (ar_in_ready),
      .in_data_i  (rd_req_i),
      .out_valid_o(ar_out_valid),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out)
  );

  assign rd_req_ready_o = ar_in_ready && init_done_i;
  assign m_axi_arvalid_o = ar_out_valid;
  assign m_axi_arid_o = ar_out.id;
  assign m_axi_araddr_o = ar_out.addr;
  assign m_axi_arlen_o = ar_out.len;
  assign m_axi_arsize_o = AxiSizeBeat;
  assign m_axi_arburst_o = AxiBurstIncr;

  assign rd_data_valid_o = m_axi_rvalid_i && init_done_i;
  assign m_axi_rready_o = rd_data_ready_i && init_done_i;
  assign rd_data_o = '{
          id: m_axi_rid_i,
          data: m_axi_rdata_i,
          resp: m_axi_rresp_i,
          last: m_axi_rlast_i
      };

  // ASSERTIONS
  `ATR_ASSERT(AwHeld_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                        (m_axi_awid_o) && $stable(m_axi_awaddr_o) && $stable(m_axi_awlen_o))
  `ATR_ASSERT(WHeld_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                       (m_axi_wdata_o) && $stable(m_axi_wstrb_o) && $stable(m_axi_wlast_o))
  `ATR_ASSERT(ArHeld_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                        (m_axi_arid_o) && $stable(m_axi_araddr_o) && $stable(m_axi_arlen_o))
  `ATR_ASSERT(IdleBeforeInit_A, !init_done_i |-> !aw_push && !rd_req_ready_o)
  `ATR_ASSERT(OneBurstAtATime_A, busy_q |-> !aw_push)
  `ATR_ASSERT(LastOnLastBeat_A, w_push |-> data_beat.last == (beat_now == len_now))
  `ATR_ASSERT(SourceId_A, aw_push |-> 32'(wr_req_i[arb_idx].id) == 32'(arb_idx))
  `ATR_ASSERT(BeatAfterAddress_A, m_axi_wvalid_o |-> credit_q != '0)
  `ATR_ASSERT(CreditBound_A, credit_q <= 3'd3)
  `ATR_ASSERT(KnownResponseId_A, m_axi_bvalid_i |-> b_known)
  `ATR_ASSUME(BHeld_M, m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable(m_axi_bid_i)
                       && $stable(m_axi_bresp_i))
  `ATR_ASSUME(RHeld_M, m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable(m_axi_rid_i)
                       && $stable(m_axi_rdata_i) && $stable(m_axi_rlast_i))
  `ATR_COVER(BackToBack_C, w_push && data_beat.last && aw_push)

`ifndef SYNTHESIS
  // Output-side burst check: every beat sent belongs to the oldest address presented in an
  // earlier cycle whose last beat is still missing, and WLAST marks exactly its last beat.
  logic        [AxiLenWidth-1:0] shown_len [$];
  int unsigned                   sent_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_len.delete();
      sent_beat <= 0;
    end else begin
      assert (shown_len.size() == 0 || !w_out_valid || m_axi_wvalid_o)
      else $error("%m: beat of a presented burst held back");
      if (w_fire) begin
        assert (shown_len.size() > 0)
        else $error("%m: beat sent before its address was presented");
        if (shown_len.size() > 0) begin
          assert (m_axi_wlast_o == (sent_beat == 32'(shown_len[0])))
          else $error("%m: WLAST not on the last beat of the burst");
        end
        if (m_axi_wlast_o) begin
          void'(shown_len.pop_front());
          sent_beat <= 0;
        end else begin
          sent_beat <= sent_beat + 1;
        end
      end
      if (aw_new) begin
        shown_len.push_back(m_axi_awlen_o);
      end
    end
  end
`endif

endmodule
