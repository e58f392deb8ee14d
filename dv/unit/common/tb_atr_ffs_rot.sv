// Rotating find-first-set against a linear search over snapshots of the bit vector.
module tb_atr_ffs_rot #(
    parameter int unsigned WIDTH = 4096
);

  import atr_tb_pkg::*;

  localparam int unsigned IdxWidth = $clog2(WIDTH);
  localparam int unsigned Latency = 3;
  localparam int unsigned Cycles = 30000;
  localparam int unsigned PhaseCycles = 1000;

  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic [   WIDTH-1:0] bits = '0;
  logic                valid = 1'b0;
  logic [IdxWidth-1:0] ptr = '0;
  logic                valid_out;
  logic                found;
  logic [IdxWidth-1:0] index;

  always #5 clk = ~clk;

  atr_ffs_rot #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .bits_i (bits),
      .valid_i(valid),
      .ptr_i  (ptr),
      .valid_o(valid_out),
      .found_o(found),
      .index_o(index)
  );

  typedef struct {
    bit          valid;
    int unsigned ptr;
  } request_t;

  logic     [WIDTH-1:0] history [$];
  request_t             requests[$];

  function automatic int first_set(logic [WIDTH-1:0] vector, int unsigned from);
    for (int unsigned k = 0; k < WIDTH; k++) begin
      if (vector[(from+k)%WIDTH]) begin
        return int'((from + k) % WIDTH);
      end
    end
    return -1;
  endfunction

  function automatic logic [WIDTH-1:0] random_bits(int unsigned mode);
    logic [WIDTH-1:0] vector = '0;
    case (mode)
      0: vector = '0;
      1: vector[$urandom_range(0, WIDTH-1)] = 1'b1;
      2: begin
        repeat ($urandom_range(2, 6)) vector[$urandom_range(0, WIDTH-1)] = 1'b1;
      end
      3: begin
        // One group only, to make the scan wrap
        int unsigned base = $urandom_range(0, (WIDTH - 1) / 64) * 64;
        repeat ($urandom_range(1, 3)) vector[(base+$urandom_range(0, 63))%WIDTH] = 1'b1;
      end
      4: begin
        for (int unsigned i = 0; i < WIDTH; i += 32) begin
          vector[i+:32] = (WIDTH - i >= 32) ? $urandom : $urandom & ((32'd1 << (WIDTH - i)) - 1);
        end
      end
      default: vector = '1;
    endcase
    return vector;
  endfunction

  task automatic run();
    int unsigned mode = 0;
    bit busy = 1'b0;
    int unsigned exact = 0;
    int unsigned loose = 0;
    int unsigned wrapped = 0;
    int unsigned found_count = 0;

    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        mode = $urandom_range(0, 5);
        busy = $urandom_range(0, 1) == 1;
        bits = random_bits(mode);
      end

      // Bits change every cycle when busy, and every 16 cycles otherwise
      if (busy || cycle % 16 == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: bits[$urandom_range(0, WIDTH-1)] = 1'b1;
          1: bits[$urandom_range(0, WIDTH-1)] = 1'b0;
          2: if (first_set(bits, 0) >= 0) bits[first_set(bits, $urandom_range(0, WIDTH-1))] = 1'b0;
          default: ;
        endcase
        if (cycle % 256 == 0 && mode != 0) bits = random_bits(mode);
      end

      valid = ($urandom_range(0, 3) != 0);
      ptr   = IdxWidth'($urandom_range(0, WIDTH - 1));
      history.push_back(bits);
      requests.push_back('{valid: valid, ptr: int'(ptr)});
      if (history.size() > Latency) begin
        void'(history.pop_front());
        void'(requests.pop_front());
      end

      // Reset in mid-traffic drops the requests in flight
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        #1;
        check(!valid_out && !found, "no result in reset");
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        for (int unsigned i = 0; i < requests.size(); i++) requests[i].valid = 1'b0;
        valid = 1'b0;
        requests[requests.size()-1].valid = 1'b0;
      end

      @(posedge clk);
      #1;
      if (history.size() == Latency) begin
        request_t request = requests[0];
        check(valid_out == request.valid, $sformatf(
              "valid %b, expected %b", valid_out, request.valid));
        if (request.valid) begin
          if (history[0] == history[1] && history[1] == history[2]) begin
            int expected = first_set(history[0], request.ptr);
            exact++;
            check(found == (expected >= 0) && (!found || int'(index) == expected), $sformatf(
                  "from %0d: found %b index %0d, expected %0d", request.ptr, found, index, expected
                  ));
            if (expected >= 0 && expected < int'(request.ptr)) wrapped++;
          end else begin
            loose++;
            check(!found || history[2][index], $sformatf("index %0d is not set", index));
          end
          if (found) found_count++;
        end else begin
          check(!found, "found without a request");
        end
      end
    end

    check(exact > Cycles / 4 && loose > Cycles / 20 && wrapped > 100 && found_count > Cycles / 4,
          $sformatf(
          "%0d exact, %0d loose, %0d wrapped, %0d found", exact, loose, wrapped, found_count));
    report();
  endtask

  initial run();

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    watchdog_expired("tb_atr_ffs_rot", Cycles * 2);
  end

endmodule
