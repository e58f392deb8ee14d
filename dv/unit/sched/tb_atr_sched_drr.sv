// Class choice of the deficit round robin against a model of the class-choice rules.
module tb_atr_sched_drr;

  import atr_pkg::*;
  import atr_sched_pkg::*;
  import atr_tb_pkg::*;

  localparam longint Floor = -(longint'(1) << (DeficitWidth - 1));
  localparam longint Ceiling = (longint'(1) << QuantumWidth) - 1;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic                                     enable = 1'b0;
  logic [ NumClasses-1:0]                   ready = '0;
  logic [ NumClasses-1:0][QuantumWidth-1:0] quantum = '0;
  logic                                     charge = 1'b0;
  logic [ ClassWidth-1:0]                   charge_class = '0;
  logic [BudgetWidth-1:0]                   charge_bytes = '0;
  logic                                     pop_valid;
  logic [ ClassWidth-1:0]                   pop_class;

  always #5 clk = ~clk;

  atr_sched_drr u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .ready_i       (ready),
      .quantum_i     (quantum),
      .charge_i      (charge),
      .charge_class_i(charge_class),
      .charge_bytes_i(charge_bytes),
      .pop_valid_o   (pop_valid),
      .pop_class_o   (pop_class)
  );

  // MODEL
  longint      deficit[NumClasses];
  int unsigned current = 0;
  int unsigned floor_hits = 0;
  int unsigned refills = 0;
  longint      lowest_seen = 0;
  longint      highest_seen = 0;
  string       phase = "";

  function automatic bit credit(int unsigned c);
    return ready[c] && deficit[c] > 0;
  endfunction

  // Expected pop of this cycle from the inputs now applied
  task automatic model_cycle(output bit valid, output int unsigned chosen, output bit refill);
    valid  = 1'b0;
    chosen = current;
    refill = 1'b0;
    if (enable) begin
      if (credit(current)) begin
        valid = 1'b1;
      end else begin
        for (int unsigned k = 1; k <= NumClasses && !valid; k++) begin
          if (credit((current + k) % NumClasses)) begin
            valid  = 1'b1;
            chosen = (current + k) % NumClasses;
          end
        end
        for (int unsigned k = 1; k <= NumClasses && !valid; k++) begin
          if (ready[(current+k)%NumClasses]) begin
            valid  = 1'b1;
            refill = 1'b1;
            chosen = (current + k) % NumClasses;
          end
        end
      end
    end
  endtask

  task automatic model_update(bit valid, int unsigned chosen, bit refill);
    for (int unsigned c = 0; c < NumClasses; c++) begin
      if (refill) begin
        deficit[c] = ready[c] ? deficit[c] + ((quantum[c] == '0) ? 1 : longint'(quantum[c])) : 0;
      end
      if (charge && charge_class == ClassWidth'(c)) begin
        deficit[c] -= longint'(charge_bytes);
      end
      if (deficit[c] < Floor) begin
        deficit[c] = Floor;
        floor_hits++;
      end
      if (deficit[c] < lowest_seen) lowest_seen = deficit[c];
      if (deficit[c] > highest_seen) highest_seen = deficit[c];
    end
    if (refill) refills++;
    if (valid) begin
      current = chosen;
    end
  endtask

  // One clock with the inputs applied: compare the pop, then the deficits after the edge.
  task automatic step();
    bit valid, refill;
    int unsigned chosen;
    #1;
    model_cycle(valid, chosen, refill);
    check(pop_valid == valid && (!valid || pop_class == ClassWidth'(chosen)),
          $sformatf("%s: pop %0b class %0d, expected %0b class %0d (ready %b)", phase, pop_valid,
                    pop_class, valid, chosen, ready));
    @(posedge clk);
    model_update(valid, chosen, refill);
    #1;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      check(longint'(u_dut.deficit_q[c]) == deficit[c],
            $sformatf("%s: class %0d deficit %0d, expected %0d", phase, c, u_dut.deficit_q[c],
                      deficit[c]));
    end
  endtask

  task automatic drive_idle();
    enable = 1'b0;
    ready  = '0;
    charge = 1'b0;
  endtask

  // RANDOM TRAFFIC
  // Quanta from 0 to the largest, charges of up to four times 64 KB and bursts of charges on
  // one class that push its deficit to the floor.
  task automatic random_phase(int unsigned cycles);
    int unsigned ready_density = 50;
    int unsigned burst_class = 0;
    int unsigned burst_left = 0;
    phase = "random";
    for (int unsigned i = 0; i < cycles; i++) begin
      if (i % 2000 == 0) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          case ($urandom_range(0, 4))
            0: quantum[c] = '0;
            1: quantum[c] = QuantumWidth'($urandom_range(1, 255));
            2: quantum[c] = QuantumWidth'(1) << $urandom_range(8, 16);
            3: quantum[c] = QuantumWidth'($urandom_range(1, (1 << QuantumWidth) - 1));
            default: quantum[c] = ClassQuantumReset;
          endcase
        end
        ready_density = $urandom_range(10, 100);
      end
      if (burst_left == 0 && $urandom_range(0, 3000) == 0) begin
        burst_class = $urandom_range(0, NumClasses - 1);
        burst_left  = $urandom_range(600, 1500);
      end
      enable = $urandom_range(0, 9) != 0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        ready[c] = $urandom_range(1, 100) <= ready_density;
      end
      if (burst_left != 0) begin
        burst_left--;
        charge = 1'b1;
        charge_class = ClassWidth'(burst_class);
        charge_bytes = BudgetWidth'(65536);
      end else begin
        charge = $urandom_range(0, 2) == 0;
        charge_class = ClassWidth'($urandom_range(0, NumClasses - 1));
        charge_bytes = ($urandom_range(0, 3) == 0) ? BudgetWidth'($urandom_range(0, 1 << 18)) :
                                                     BudgetWidth'($urandom_range(1, 65536));
      end
      step();
    end
    drive_idle();
  endtask

  // WAKES OF ONE CLASS
  // Every flow of class 1 is woken while class 0 holds the turn with pops that grant nothing,
  // so class 1 is charged 64 KB a clock without a refill. 640 charges take it 8 MB past the
  // floor. Class 0 then goes idle with classes 1 and 2 ready: the refill pops class 1 once at
  // the floor and class 2 holds the turn on its fresh quantum.
  task automatic wake_phase();
    phase = "wakes";
    for (int unsigned c = 0; c < NumClasses; c++) quantum[c] = ClassQuantumReset;
    ready = 8'b0000_0001;
    enable = 1'b1;
    charge = 1'b0;
    repeat (4) step();
    ready = 8'b0000_0011;
    step();
    check(deficit[0] > 0 && current == 0, "class 0 holds the turn before the wakes");
    for (int unsigned i = 0; i < 640; i++) begin
      charge = 1'b1;
      charge_class = 3'd1;
      charge_bytes = BudgetWidth'(65536);
      step();
    end
    charge = 1'b0;
    check(deficit[1] == Floor, $sformatf("class 1 at the floor after the wakes, %0d", deficit[1]));
    ready = 8'b0000_0110;
    for (int unsigned i = 0; i < 64; i++) begin
      step();
      check(!pop_valid || i == 0 || pop_class == 3'd2,
            $sformatf("class 2 keeps the turn %0d cycles after class 0 went idle, got class %0d", i,
                      pop_class));
    end
    drive_idle();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    for (int unsigned c = 0; c < NumClasses; c++) begin
      deficit[c] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test)
      "random": random_phase(200000);
      "wakes": wake_phase();
      default: check(1'b0, {"unknown test ", test});
    endcase
    $display("%s: %0d refills, %0d floor hits, deficits %0d to %0d", test, refills, floor_hits,
             lowest_seen, highest_seen);
    check(floor_hits > 0, "some charge reached the floor");
    check(highest_seen <= Ceiling,
          $sformatf("deficit at most %0d, got %0d", Ceiling, highest_seen));
    report();
  end

  initial begin
    repeat (2000000) @(posedge clk);
    watchdog_expired("tb_atr_sched_drr", 2000000);
  end

endmodule
