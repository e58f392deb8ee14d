// Reciprocal outputs against a model written from the arithmetic rules, and their error.
module tb_atr_recip;

  import atr_tb_pkg::*;

  localparam int unsigned RandomInputs = 100000;
  localparam int unsigned Narrow = 16;

  logic              clk = 1'b0;
  logic              en = 1'b0;
  logic [      31:0] x = '0;
  logic [      23:0] y;
  logic [      15:0] y16;
  logic [       4:0] e;
  logic [Narrow-1:0] x_narrow = '0;
  logic [      23:0] y_narrow;
  logic [      15:0] y16_narrow;
  logic [       3:0] e_narrow;

  always #5 clk = ~clk;

  atr_recip #(
      .IN_WIDTH(32)
  ) u_dut (
      .clk_i(clk),
      .en_i (en),
      .x_i  (x),
      .y_o  (y),
      .y16_o(y16),
      .e_o  (e)
  );

  atr_recip #(
      .IN_WIDTH(Narrow)
  ) u_narrow (
      .clk_i(clk),
      .en_i (en),
      .x_i  (x_narrow),
      .y_o  (y_narrow),
      .y16_o(y16_narrow),
      .e_o  (e_narrow)
  );

  // MODEL
  typedef struct {
    longint unsigned x;
    longint unsigned y1;
    longint unsigned e;
  } result_t;

  function automatic longint unsigned seed_entry(longint unsigned i);
    return (65536 * 2048 * 2 + (2048 + 2 * i + 1)) / (2 * (2048 + 2 * i + 1));
  endfunction

  function automatic result_t model(longint unsigned value);
    result_t r;
    longint unsigned n, i, m24, y0, p, q, t;
    r.x = (value == 0) ? 1 : value;
    r.e = 0;
    for (int k = 0; k < 32; k++) begin
      if (r.x[k]) r.e = longint'(k);
    end
    n = (r.x << (31 - r.e)) & 64'hffff_ffff;
    i = (n >> 21) & 1023;
    m24 = (n >> 8) & 64'hff_ffff;
    y0 = seed_entry(i);
    p = m24 * y0;
    q = (p >> 16) & 64'h1ff_ffff;
    t = ((64'd1 << 24) - q) & 64'h1ff_ffff;
    r.y1 = (y0 * t) >> 15;
    return r;
  endfunction

  // STIMULUS
  longint unsigned inputs[$];

  function automatic void add_input(longint unsigned value);
    inputs.push_back(value & 64'hffff_ffff);
  endfunction

  initial begin
    for (int k = 0; k < 32; k++) begin
      add_input(64'd1 << k);
      add_input((64'd1 << (k + 1)) - 1);
      add_input((64'd1 << k) + 1);
    end
    add_input(0);
    add_input(64'hffff_ffff);
    for (longint unsigned i = 0; i < 1024; i++) begin
      add_input((64'd1 << 31) | (i << 21));
      add_input((64'd1 << 31) | (i << 21) | 64'h1f_ffff);
      add_input(1024 + i);
    end
    for (int unsigned k = 0; k < RandomInputs; k++) begin
      case (k % 4)
        0: add_input(64'($urandom));
        1: add_input(64'($urandom) >> $urandom_range(0, 31));
        2: add_input(64'($urandom_range(0, 4095)));
        default: add_input(64'($urandom) | 64'h8000_0000);
      endcase
    end
  end

  // CHECKS
  task automatic run();
    longint unsigned issued[$];
    longint unsigned issued_narrow[$];
    int unsigned next = 0;
    int unsigned outstanding = 0;
    int unsigned table_errors = 0;
    int unsigned error_fails = 0;
    real worst = 0.0;

    // The seed table from the real-valued rule agrees with the integer rule
    for (longint unsigned i = 0; i < 1024; i++) begin
      real exact;
      exact = 65536.0 / (1.0 + real'(2 * i + 1) / 2048.0) + 0.5;
      if (longint'($floor(exact)) != longint'(seed_entry(i))) table_errors++;
    end
    check(table_errors == 0, $sformatf("%0d seed entries differ between the rules", table_errors));

    @(posedge clk);
    while (next < inputs.size() || outstanding > 0) begin
      en = ($urandom_range(0, 7) != 0) || next >= inputs.size();
      if (en && next < inputs.size()) begin
        x = inputs[next][31:0];
        x_narrow = Narrow'(inputs[next]);
        issued.push_back(inputs[next]);
        issued_narrow.push_back(inputs[next] & 64'hffff);
        next++;
        outstanding++;
      end else if (en) begin
        issued.push_back(64'hffff_ffff_ffff_ffff);
        issued_narrow.push_back(64'hffff_ffff_ffff_ffff);
      end
      @(posedge clk);
      #1;
      if (en && issued.size() >= 3) begin
        longint unsigned value = issued.pop_front();
        longint unsigned value_narrow = issued_narrow.pop_front();
        if (value != 64'hffff_ffff_ffff_ffff) begin
          result_t r = model(value);
          real approx, rel;
          outstanding--;
          check(64'(y) == r.y1 && 64'(e) == r.e, $sformatf(
                "x %0d: y %0d e %0d, expected y %0d e %0d", value, y, e, r.y1, r.e));
          check(y16 == y[23:8], "y16 is the top of y");
          approx = real'(y) * (2.0 ** -24.0) * (2.0 ** -real'(e));
          rel = approx * real'(r.x) - 1.0;
          if (rel < 0.0) rel = -rel;
          if (rel > worst) worst = rel;
          if (rel >= 2.0 ** -20.0) error_fails++;
        end
        if (value_narrow != 64'hffff_ffff_ffff_ffff) begin
          result_t r = model(value_narrow);
          check(64'(y_narrow) == r.y1 && 64'(e_narrow) == r.e, $sformatf(
                "narrow x %0d: y %0d e %0d, expected y %0d e %0d",
                value_narrow,
                y_narrow,
                e_narrow,
                r.y1,
                r.e
                ));
        end
      end
    end
    check(error_fails == 0, $sformatf(
          "%0d results with relative error at or above 2^-20", error_fails));
    $display("worst relative error %e (2^%0.2f), %0d inputs", worst, $ln(worst) / $ln(2.0),
             inputs.size());
    report();
  endtask

  initial run();

  initial begin
    repeat (400000) @(posedge clk);
    watchdog_expired("tb_atr_recip", 400000);
  end

endmodule
