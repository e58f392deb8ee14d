// Reset from an unknown start on the synthesized netlist of the top.
`timescale 1ns / 10ps

module tb_gls_xstart;

  localparam int ResetCycles = 16;
  localparam int ControlOutputs = 14;

  logic         clk;
  logic         rst_n;
  logic [ 63:0] time_ns;
  logic         irq;

  logic         axil_awready;
  logic         axil_wready;
  logic         axil_bvalid;
  logic [  1:0] axil_bresp;
  logic         axil_arready;
  logic         axil_rvalid;
  logic [ 31:0] axil_rdata;
  logic [  1:0] axil_rresp;

  logic         fb_tready;
  logic         db_tready;
  logic         gnt_tvalid;
  logic [ 63:0] gnt_tdata;

  logic         axi_awvalid;
  logic [  3:0] axi_awid;
  logic [ 63:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic         axi_wvalid;
  logic [255:0] axi_wdata;
  logic [ 31:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_bready;
  logic         axi_arvalid;
  logic [  3:0] axi_arid;
  logic [ 63:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic         axi_rready;

  // DEVICE UNDER TEST
  // Every input other than the clock and reset is idle and known from time 0. Every flop of
  // the netlist starts unknown.
  atr_top_netlist u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .time_ns_i       (time_ns),
      .irq_o           (irq),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(axil_awready),
      .s_axil_awaddr_i (16'd0),
      .s_axil_awprot_i (3'd0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (axil_wready),
      .s_axil_wdata_i  (32'd0),
      .s_axil_wstrb_i  (4'd0),
      .s_axil_bvalid_o (axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (axil_bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(axil_arready),
      .s_axil_araddr_i (16'd0),
      .s_axil_arprot_i (3'd0),
      .s_axil_rvalid_o (axil_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (axil_rdata),
      .s_axil_rresp_o  (axil_rresp),
      .s_fb_tvalid_i   (1'b0),
      .s_fb_tready_o   (fb_tready),
      .s_fb_tdata_i    (128'd0),
      .s_db_tvalid_i   (1'b0),
      .s_db_tready_o   (db_tready),
      .s_db_tdata_i    (64'd0),
      .m_gnt_tvalid_o  (gnt_tvalid),
      .m_gnt_tready_i  (1'b1),
      .m_gnt_tdata_o   (gnt_tdata),
      .m_axi_awvalid_o (axi_awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (axi_awid),
      .m_axi_awaddr_o  (axi_awaddr),
      .m_axi_awlen_o   (axi_awlen),
      .m_axi_awsize_o  (axi_awsize),
      .m_axi_awburst_o (axi_awburst),
      .m_axi_wvalid_o  (axi_wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (axi_wdata),
      .m_axi_wstrb_o   (axi_wstrb),
      .m_axi_wlast_o   (axi_wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (axi_bready),
      .m_axi_bid_i     (4'd0),
      .m_axi_bresp_i   (2'd0),
      .m_axi_arvalid_o (axi_arvalid),
      .m_axi_arready_i (1'b1),
      .m_axi_arid_o    (axi_arid),
      .m_axi_araddr_o  (axi_araddr),
      .m_axi_arlen_o   (axi_arlen),
      .m_axi_arsize_o  (axi_arsize),
      .m_axi_arburst_o (axi_arburst),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (axi_rready),
      .m_axi_rid_i     (4'd0),
      .m_axi_rdata_i   (256'd0),
      .m_axi_rresp_i   (2'd0),
      .m_axi_rlast_i   (1'b0)
  );

  // CONTROL OUTPUTS
  // Every output but irq_o is a valid or ready, which reset holds low.
  logic [ControlOutputs-1:0] control;
  assign control = {
    irq,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    fb_tready,
    db_tready,
    gnt_tvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready
  };

  function automatic string control_name(int index);
    case (index)
      13: return "irq_o";
      12: return "s_axil_awready_o";
      11: return "s_axil_wready_o";
      10: return "s_axil_bvalid_o";
      9: return "s_axil_arready_o";
      8: return "s_axil_rvalid_o";
      7: return "s_fb_tready_o";
      6: return "s_db_tready_o";
      5: return "m_gnt_tvalid_o";
      4: return "m_axi_awvalid_o";
      3: return "m_axi_wvalid_o";
      2: return "m_axi_bready_o";
      1: return "m_axi_arvalid_o";
      default: return "m_axi_rready_o";
    endcase
  endfunction

  // CLOCK AND TIME
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial time_ns = 64'd0;
  always @(posedge clk) time_ns <= time_ns + 64'd10;

  // CHECKS
  // Outputs are sampled at the falling edge, each sample is one check, and the first unknown
  // or wrong bit of each output is reported.
  int passed;
  int failed;
  bit [ControlOutputs-1:0] reported;

  task automatic check_outputs(bit in_reset, int cycle);
    for (int i = 0; i < ControlOutputs; i++) begin
      bit bad;
      bad = (control[i] !== 1'b0 && control[i] !== 1'b1) ||
          (in_reset && i != 13 && control[i] !== 1'b0);
      if (bad) begin
        failed++;
        if (!reported[i]) begin
          reported[i] = 1'b1;
          if (in_reset) begin
            $display("FAIL %s is %b in cycle %0d of reset", control_name(i), control[i], cycle);
          end else begin
            $display("FAIL %s is %b in cycle %0d after reset", control_name(i), control[i], cycle);
          end
        end
      end else begin
        passed++;
      end
    end
  endtask

  // MAIN
  // +RESET_X leaves rst_ni unknown, so every output not tied to a constant must fail.
  initial begin
    int cycles;
    int unknown;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 500;
    passed = 0;
    failed = 0;
    reported = '0;
    rst_n = $test$plusargs("RESET_X") ? 1'bx : 1'b0;

    // reset from the first edge, checked from its third cycle
    for (int c = 0; c < ResetCycles; c++) begin
      @(negedge clk);
      if (c >= 2) check_outputs(1'b1, c);
    end
    if (!$test$plusargs("RESET_X")) rst_n = 1'b1;

    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      check_outputs(1'b0, c);
    end

    unknown = 0;
    for (int i = 0; i < 64; i++) begin
      if (gnt_tdata[i] !== 1'b0 && gnt_tdata[i] !== 1'b1) unknown++;
    end
    $display("m_gnt_tdata_o has %0d unknown bits at the end", unknown);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
