// Record bitmap of evicted flows with work, and the fetch-back scanner that walks it.
`include "atr_assert.svh"

module atr_spill_scan
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // init sweep clears one word per cycle
    input logic                       sweep_i,
    input logic [BitmapWordWidth-1:0] sweep_word_i,
    input logic                       init_done_i,

    // bit updates, one per cycle
    input logic                   op_valid_i,
    input logic                   op_set_i,
    input logic [FlowIdWidth-1:0] op_flow_i,

    // candidate for a fetch-back, judged in the cycle it is shown
    output logic                   cand_valid_o,
    output logic [FlowIdWidth-1:0] cand_flow_o,
    input  logic                   cand_take_i,   // a fetch entry was taken, the bit clears
    input  logic                   cand_skip_i,   // slot busy, try again on the next pass
    input  logic                   scan_enable_i,

    // residency writes, which start and end a slot's protection from fetch-backs
    input logic                 res_valid_i,
    input logic                 res_set_i,
    input logic [SlotWidth-1:0] res_slot_i,

    output logic [FlowIdWidth:0] recorded_o
);

  localparam int unsigned Words = BitmapWords;
  localparam int unsigned WordBits = BitmapWordBits;
  localparam int unsigned WordWidth = BitmapWordWidth;
  localparam int unsigned BitWidth = BitmapBitWidth;

  // BITMAP RAM
  logic                 ram_re;
  logic [WordWidth-1:0] ram_raddr;
  logic [ WordBits-1:0] ram_rdata;
  logic                 ram_we;
  logic [WordWidth-1:0] ram_waddr;
  logic [ WordBits-1:0] ram_wdata;

  atr_sram_1r1w #(
      .DEPTH      (Words),
      .WIDTH      (WordBits),
      .WRITE_FIRST(1'b1)
  ) u_bitmap (
      .clk_i  (clk_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // READ-MODIFY-WRITE
  // The read of an update returns the write made in the same cycle, so updates to one word
  // can follow each other every cycle.
  logic                   upd_valid_q;
  logic                   upd_set_q;
  logic [FlowIdWidth-1:0] upd_flow_q;
  logic [   WordBits-1:0] upd_word;
  logic                   upd_old;
  logic [  WordWidth-1:0] upd_index;
  logic [   BitWidth-1:0] upd_bit;
  logic [      Words-1:0] summary_q;
  logic [  FlowIdWidth:0] recorded_q;

  assign upd_index = upd_flow_q[FlowIdWidth-1:BitWidth];
  assign upd_bit   = upd_flow_q[BitWidth-1:0];

  always_comb begin
    upd_word = ram_rdata;
    upd_old = ram_rdata[upd_bit];
    upd_word[upd_bit] = upd_set_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      upd_set_q   <= 1'b0;
      upd_flow_q  <= '0;
      summary_q   <= '0;
      recorded_q  <= '0;
    end else begin
      upd_valid_q <= op_valid_i;
      if (op_valid_i) begin
        upd_set_q  <= op_set_i;
        upd_flow_q <= op_flow_i;
      end
      if (upd_valid_q) begin
        summary_q[upd_index] <= |upd_word;
        if (upd_set_q && !upd_old) begin
          recorded_q <= recorded_q + 1'b1;
        end else if (!upd_set_q && upd_old) begin
          recorded_q <= recorded_q - 1'b1;
        end
      end
    end
  end

  assign recorded_o = recorded_q;

  // SCANNER
  // A step picks the next non-empty word from the summary and reads it, and the next cycle
  // shows the first set bit at or after the pointer. An update in that cycle may clear the
  // bit, so the owner neither takes nor skips the candidate then, and the step is made again.
  logic [FlowIdWidth-1:0] ptr_q;
  logic [  WordWidth-1:0] ptr_word;
  logic [   BitWidth-1:0] ptr_bit;
  logic [      Words-1:0] upper_words;
  logic                   upper_any;
  logic [  WordWidth-1:0] upper_index;
  logic                   lower_any;
  logic [  WordWidth-1:0] lower_index;
  logic                   step;
  logic [  WordWidth-1:0] step_word;
  logic                   look_valid_q;
  logic [  WordWidth-1:0] look_word_q;
  logic                   look_masked_q;
  logic [   WordBits-1:0] look_bits;
  logic                   look_any;
  logic [   BitWidth-1:0] look_bit;

  assign ptr_word = ptr_q[FlowIdWidth-1:BitWidth];
  assign ptr_bit  = ptr_q[BitWidth-1:0];

  always_comb begin
    for (int unsigned w = 0; w < Words; w++) begin
      upper_words[w] = summary_q[w] && (WordWidth'(w) >= ptr_word);
    end
  end

  atr_ffs #(
      .WIDTH(Words)
  ) u_upper (
      .bits_i (upper_words),
      .any_o  (upper_any),
      .index_o(upper_index)
  );

  atr_ffs #(
      .WIDTH(Words)
  ) u_lower (
      .bits_i (summary_q),
      .any_o  (lower_any),
      .index_o(lower_index)
  );

  assign step_word = upper_any ? upper_index : lower_index;
  assign step = init_done_i && scan_enable_i && !op_valid_i && lower_any && !look_valid_q;

  assign ram_re    = sweep_i ? 1'b0 : (op_valid_i || step);
  assign ram_raddr = op_valid_i ? op_flow_i[FlowIdWidth-1:BitWidth] : step_word;
  assign ram_we    = sweep_i || upd_valid_q;
  assign ram_waddr = sweep_i ? sweep_word_i : upd_index;
  assign ram_wdata = sweep_i ? '0 : upd_word;

  // RESIDENCY
  // A slot made resident is marked in the bank of the current period, and a bank is cleared in
  // the first cycle of its period, so a mark lasts between one and two periods. A fetch-back
  // candidate whose slot is marked is passed over like a skipped one.
  logic [ResidencyWidth-1:0] period_count_q;
  logic                      period_bank_q;
  logic                      period_start;
  logic [      WordBits-1:0] young_q          [2][YoungWords];
  logic [      WordBits-1:0] young_word;
  logic [YoungWordWidth-1:0] look_young_index;

  assign period_start = (period_count_q == '0);

  // The mark is written after the clear, so a mark made in the first cycle of a period is kept
  // and a flow installed then is not open to a fetch-back at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_count_q <= '0;
      period_bank_q  <= 1'b0;
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned w = 0; w < YoungWords; w++) begin
          young_q[b][w] <= '0;
        end
      end
    end else begin
      period_count_q <= period_count_q + 1'b1;
      if (period_count_q == '1) begin
        period_bank_q <= !period_bank_q;
      end
      if (period_start) begin
        for (int unsigned w = 0; w < YoungWords; w++) begin
          young_q[period_bank_q][w] <= '0;
        end
      end
      if (res_valid_i && res_set_i) begin
        young_q[period_bank_q][res_slot_i[SlotWidth-1:BitWidth]][res_slot_i[BitWidth-1:0]] <= 1'b1;
      end else if (res_valid_i) begin
        young_q[0][res_slot_i[SlotWidth-1:BitWidth]][res_slot_i[BitWidth-1:0]] <= 1'b0;
        young_q[1][res_slot_i[SlotWidth-1:BitWidth]][res_slot_i[BitWidth-1:0]] <= 1'b0;
      end
    end
  end

  assign look_young_index = look_word_q[YoungWordWidth-1:0];
  assign young_word = young_q[0][look_young_index] | young_q[1][look_young_index];

  // RESERVATIONS
  // Each slot holds one tag. The first recorded flow of a slot that a look passes over for
  // residency reserves the slot, and once the mark has ended only that tag can be taken. Any
  // clear of the reserved flow's bit frees the slot, so the flows of one slot take turns in
  // ID order. The RAM is read with the bitmap word and written in the look or update cycle.
  localparam int unsigned ResTagWidth = SpillTagWidth;
  localparam int unsigned ResBits = WordBits * (1 + ResTagWidth);

  logic                      res_ram_re;
  logic [YoungWordWidth-1:0] res_ram_raddr;
  logic [       ResBits-1:0] res_ram_rdata;
  logic                      res_ram_we;
  logic [YoungWordWidth-1:0] res_ram_waddr;
  logic [       ResBits-1:0] res_ram_wdata;
  logic [      WordBits-1:0] hold_valid;
  logic [   ResTagWidth-1:0] hold_tag         [WordBits];
  logic [   ResTagWidth-1:0] look_tag;
  logic [      WordBits-1:0] hold_ok;
  logic [      WordBits-1:0] pass_mask;
  logic [      WordBits-1:0] reserve_bits;
  logic [      WordBits-1:0] look_valid_next;
  logic [      WordBits-1:0] upd_valid_next;
  logic [   ResTagWidth-1:0] upd_tag;
  logic                      upd_release;
  logic [       ResBits-1:0] look_wdata;
  logic [       ResBits-1:0] upd_wdata;

  atr_sram_1r1w #(
      .DEPTH      (YoungWords),
      .WIDTH      (ResBits),
      .WRITE_FIRST(1'b1)
  ) u_reserve (
      .clk_i  (clk_i),
      .re_i   (res_ram_re),
      .raddr_i(res_ram_raddr),
      .rdata_o(res_ram_rdata),
      .we_i   (res_ram_we),
      .waddr_i(res_ram_waddr),
      .wdata_i(res_ram_wdata)
  );

  assign look_tag = look_word_q[WordWidth-1:YoungWordWidth];
  assign upd_tag  = upd_flow_q[FlowIdWidth-1:SlotWidth];

  always_comb begin
    hold_valid = res_ram_rdata[WordBits-1:0];
    for (int unsigned b = 0; b < WordBits; b++) begin
      hold_tag[b] = res_ram_rdata[WordBits+b*ResTagWidth+:ResTagWidth];
      hold_ok[b]  = !hold_valid[b] || (hold_tag[b] == look_tag);
    end
  end

  // bits below the pointer count only once the scan has wrapped past its word
  assign pass_mask = look_masked_q ? ({WordBits{1'b1}} << ptr_bit) : {WordBits{1'b1}};
  // A candidate skipped because its slot is busy reserves too. Its slot is then fetching for
  // another ID that is not yet marked, and without the reservation the pass would go on past
  // it and could reach it at the same point in every later pass.
  always_comb begin
    reserve_bits = ram_rdata & young_word & ~hold_valid & pass_mask;
    if (cand_valid_o && cand_skip_i && !hold_valid[look_bit]) begin
      reserve_bits[look_bit] = 1'b1;
    end
  end
  assign upd_release = !upd_set_q && hold_valid[upd_bit] && (hold_tag[upd_bit] == upd_tag);

  always_comb begin
    look_valid_next = hold_valid | reserve_bits;
    look_wdata      = res_ram_rdata;
    look_wdata[WordBits-1:0] = look_valid_next;
    for (int unsigned b = 0; b < WordBits; b++) begin
      if (reserve_bits[b]) begin
        look_wdata[WordBits+b*ResTagWidth+:ResTagWidth] = look_tag;
      end
    end
    upd_valid_next = hold_valid;
    upd_valid_next[upd_bit] = 1'b0;
    upd_wdata = res_ram_rdata;
    upd_wdata[WordBits-1:0] = upd_valid_next;
  end

  assign res_ram_re    = ram_re;
  assign res_ram_raddr = ram_raddr[YoungWordWidth-1:0];
  assign res_ram_we    = sweep_i || (upd_valid_q && upd_release) ||
                         (look_valid_q && (reserve_bits != '0));
  assign res_ram_waddr = sweep_i ? sweep_word_i[YoungWordWidth-1:0] :
                         upd_valid_q ? upd_index[YoungWordWidth-1:0] :
                         look_word_q[YoungWordWidth-1:0];
  assign res_ram_wdata = sweep_i ? '0 : upd_valid_q ? upd_wdata : look_wdata;

  always_comb begin
    look_bits = ram_rdata & ~young_word & hold_ok & pass_mask;
  end

  atr_ffs #(
      .WIDTH(WordBits)
  ) u_bit (
      .bits_i (look_bits),
      .any_o  (look_any),
      .index_o(look_bit)
  );

  assign cand_valid_o = look_valid_q && look_any;
  assign cand_flow_o  = {look_word_q, look_bit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q         <= '0;
      look_valid_q  <= 1'b0;
      look_word_q   <= '0;
      look_masked_q <= 1'b0;
    end else begin
      look_valid_q <= step;
      if (step) begin
        look_word_q   <= step_word;
        look_masked_q <= upper_any && (upper_index == ptr_word);
      end
      if (look_valid_q && !look_any) begin
        ptr_q <= {look_word_q + 1'b1, {BitWidth{1'b0}}};
      end else if (cand_valid_o && (cand_take_i || cand_skip_i)) begin
        ptr_q <= cand_flow_o + 1'b1;
      end
    end
  end

  // CHECKS
  `ATR_ASSERT(TakeOrSkip_A, !(cand_take_i && cand_skip_i))
  `ATR_ASSERT(TakeOnCandidate_A, (cand_take_i || cand_skip_i) |-> cand_valid_o)
  `ATR_ASSERT(NoUpdateInSweep_A, sweep_i |-> !op_valid_i && !upd_valid_q)
  `ATR_ASSERT(TakeOld_A, cand_take_i |-> !young_word[cand_flow_o[BitWidth-1:0]])
  `ATR_ASSERT(TakeReserved_A, cand_take_i |-> hold_ok[cand_flow_o[BitWidth-1:0]])
  `ATR_ASSERT(LookApartFromUpdate_A, !(look_valid_q && upd_valid_q))
  `ATR_ASSERT(MarkKept_A, res_valid_i && res_set_i |=> young_q[$past(period_bank_q)][$past
                          (res_slot_i[SlotWidth-1:BitWidth])][$past(res_slot_i[BitWidth-1:0])])
  `ATR_ASSERT(RecordedBound_A, recorded_q <= (FlowIdWidth + 1)'(1 << FlowIdWidth))

endmodule
