// Random traffic through both RAM wrappers at several shapes, checked against testbench arrays.
module tb_eam_ram;

  localparam int CYCLES = 20000;
  localparam int COLLISION_CYCLES = 2000;
  localparam int COLLISION_RUN = 8;  // cycles on one word before the next
  localparam int MIN_CHECKED = 1000;  // checked reads per instance

  // Flop arrays, one macro, tiles in rows and columns, a depth short of a power of two
  // The last four register the request, as flops, in one copy, in groups of
  // one row, and in groups of three rows of two columns (comb's pattern copy)
  localparam int ONE_PORT_SHAPES = 9;
  localparam int ONE_PORT_DEPTH[ONE_PORT_SHAPES] = '{
      64,
      4096,
      1024,
      200,
      512,
      64,
      4096,
      1024,
      16384
  };
  localparam int ONE_PORT_WIDTH[ONE_PORT_SHAPES] = '{16, 48, 34, 24, 300, 16, 48, 34, 73};
  localparam int ONE_PORT_LATENCY[ONE_PORT_SHAPES] = '{1, 1, 1, 1, 1, 2, 2, 2, 2};
  localparam int ONE_PORT_GROUP[ONE_PORT_SHAPES] = '{0, 0, 0, 0, 0, 0, 0, 1, 3};

  // The last three hold their writes in groups of tile rows, one group a row,
  // three rows, and two rows of two columns
  localparam int TWO_PORT_SHAPES = 7;
  localparam int TWO_PORT_DEPTH[TWO_PORT_SHAPES] = '{32, 96, 1024, 300, 1024, 1024, 300};
  localparam int TWO_PORT_WIDTH[TWO_PORT_SHAPES] = '{8, 46, 34, 70, 34, 34, 70};
  localparam int TWO_PORT_GROUP[TWO_PORT_SHAPES] = '{0, 0, 0, 0, 1, 3, 2};

  logic clk;
  logic running;
  logic colliding;
  logic alternating;
  int one_port_errors[ONE_PORT_SHAPES];
  int one_port_checked[ONE_PORT_SHAPES];
  int one_port_followed[ONE_PORT_SHAPES];
  int two_port_errors[TWO_PORT_SHAPES];
  int two_port_checked[TWO_PORT_SHAPES];
  int two_port_collisions[TWO_PORT_SHAPES];
  int two_port_directed[TWO_PORT_SHAPES];
  int two_port_followed[TWO_PORT_SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Half the addresses land in the first or last eight words to make hits and collisions
  function automatic int pick_address(input int depth);
    int choice = $urandom_range(3);
    case (choice)
      0: return $urandom_range(7);
      1: return depth - 1 - $urandom_range(7);
      default: return $urandom_range(depth - 1);
    endcase
  endfunction

  // ==========================================================================
  // ONE-PORT RAM
  // ==========================================================================
  for (genvar shape = 0; shape < ONE_PORT_SHAPES; shape++) begin : g_one_port
    localparam int DEPTH = ONE_PORT_DEPTH[shape];
    localparam int WIDTH = ONE_PORT_WIDTH[shape];
    localparam int ADDR_W = $clog2(DEPTH);

    logic en;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;

    localparam int LATENCY = ONE_PORT_LATENCY[shape];

    logic [WIDTH-1:0] model[DEPTH];
    bit known[DEPTH];
    bit expect_valid[LATENCY];
    logic [WIDTH-1:0] expect_data[LATENCY];
    int last_write_address = -1;  // word written in the cycle before

    eam_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .LATENCY(LATENCY),
        .GROUP_ROWS(ONE_PORT_GROUP[shape])
    ) u_dut (
        .i_clk(clk),
        .i_en(en),
        .i_we(we),
        .i_addr(addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    initial begin
      for (int word = 0; word < DEPTH; word++) begin
        known[word] = 1'b0;
      end
      en = 1'b0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        expect_valid[stage] = 1'b0;
      end
      one_port_errors[shape]   = 0;
      one_port_checked[shape]  = 0;
      one_port_followed[shape] = 0;
    end

    function automatic logic [WIDTH-1:0] random_data();
      logic [WIDTH+31:0] value;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        value[bit_index+:32] = $urandom();
      end
      return value[WIDTH-1:0];
    endfunction

    // Alternating case: writes go in turn to a word at each end of the RAM,
    // and each is read back in the next cycle
    int run_cycle = 0;
    int run_address = 0;
    int other_address = 0;

    always @(negedge clk) begin
      if (alternating) begin
        if (run_cycle == 0) begin
          run_address   = $urandom_range(7);
          other_address = DEPTH - 1 - $urandom_range(7);
        end
        en   <= 1'b1;
        we   <= run_cycle % 2 == 0;
        addr <= ADDR_W'(run_cycle % 4 < 2 ? run_address : other_address);
        run_cycle = (run_cycle + 1) % COLLISION_RUN;
      end else begin
        en   <= running && $urandom_range(3) != 0;
        we   <= $urandom_range(1) != 0;
        addr <= ADDR_W'(pick_address(DEPTH));
      end
      wdata <= random_data();
    end

    // Read-first: a write returns the word it replaces
    always @(posedge clk) begin
      if (expect_valid[LATENCY-1]) begin
        one_port_checked[shape]++;
        if (rdata !== expect_data[LATENCY-1]) begin
          one_port_errors[shape]++;
          $display("ram_1p %0dx%0d: read %h, expected %h at %0t", DEPTH, WIDTH, rdata,
                   expect_data[LATENCY-1], $time);
        end
      end
      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        expect_valid[stage] <= expect_valid[stage-1];
        expect_data[stage]  <= expect_data[stage-1];
      end
      expect_valid[0] <= 1'b0;
      if (en === 1'b1) begin
        expect_valid[0] <= known[addr];
        expect_data[0]  <= model[addr];
        if (alternating && !we && int'(addr) == last_write_address && known[addr]) begin
          one_port_followed[shape]++;
        end
        if (we) begin
          model[addr] <= wdata;
          known[addr] <= 1'b1;
        end
      end
      last_write_address <= en === 1'b1 && we ? int'(addr) : -1;
    end
  end

  // ==========================================================================
  // ONE-READ ONE-WRITE RAM
  // ==========================================================================
  for (genvar shape = 0; shape < TWO_PORT_SHAPES; shape++) begin : g_two_port
    localparam int DEPTH = TWO_PORT_DEPTH[shape];
    localparam int WIDTH = TWO_PORT_WIDTH[shape];
    localparam int ADDR_W = $clog2(DEPTH);

    logic re;
    logic [ADDR_W-1:0] raddr;
    logic [WIDTH-1:0] rdata;
    logic we;
    logic [ADDR_W-1:0] waddr;
    logic [WIDTH-1:0] wdata;

    logic [WIDTH-1:0] model[DEPTH];
    bit known[DEPTH];
    bit expect_valid;
    logic [WIDTH-1:0] expect_data;
    int held_address = -1;  // word written in the cycle before

    eam_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .GROUP_ROWS(TWO_PORT_GROUP[shape])
    ) u_dut (
        .i_clk(clk),
        .i_re(re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we(we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );

    initial begin
      for (int word = 0; word < DEPTH; word++) begin
        known[word] = 1'b0;
      end
      re = 1'b0;
      we = 1'b0;
      expect_valid = 1'b0;
      two_port_errors[shape] = 0;
      two_port_checked[shape] = 0;
      two_port_collisions[shape] = 0;
      two_port_directed[shape] = 0;
      two_port_followed[shape] = 0;
    end

    function automatic logic [WIDTH-1:0] random_data();
      logic [WIDTH+31:0] value;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        value[bit_index+:32] = $urandom();
      end
      return value[WIDTH-1:0];
    endfunction

    // Collision case: runs of cycles that read and write one word, so that every read meets a
    // write in its own cycle and the write of the cycle before. One cycle of each run writes
    // nothing.
    int run_cycle = 0;
    int run_address = 0;

    // Alternating case: writes go in turn to a word at each end of the RAM,
    // which lie in different groups of tile rows, and each read takes the word
    // written in its own cycle or in the cycle before.
    int other_address = 0;
    int last_write_address = 0;

    always @(negedge clk) begin
      int write_address;
      if (alternating) begin
        if (run_cycle == 0) begin
          run_address   = $urandom_range(7);
          other_address = DEPTH - 1 - $urandom_range(7);
        end
        write_address = run_cycle % 2 == 0 ? run_address : other_address;
        re <= 1'b1;
        we <= 1'b1;
        waddr <= ADDR_W'(write_address);
        raddr <= ADDR_W'($urandom_range(1) == 0 ? write_address : last_write_address);
        last_write_address = write_address;
        run_cycle = (run_cycle + 1) % COLLISION_RUN;
      end else if (colliding) begin
        if (run_cycle == 0) begin
          run_address = pick_address(DEPTH);
        end
        re <= 1'b1;
        we <= run_cycle != COLLISION_RUN / 2;
        waddr <= ADDR_W'(run_address);
        raddr <= ADDR_W'(run_address);
        run_cycle = (run_cycle + 1) % COLLISION_RUN;
      end else begin
        write_address = pick_address(DEPTH);
        re <= running && $urandom_range(3) != 0;
        we <= running && $urandom_range(1) != 0;
        waddr <= ADDR_W'(write_address);
        raddr <= ADDR_W'($urandom_range(3) == 0 ? write_address : pick_address(DEPTH));
      end
      wdata <= random_data();
    end

    // A read of the word written in the same cycle returns the old word
    always @(posedge clk) begin
      if (expect_valid) begin
        two_port_checked[shape]++;
        if (rdata !== expect_data) begin
          two_port_errors[shape]++;
          $display("ram_1r1w %0dx%0d: read %h, expected %h at %0t", DEPTH, WIDTH, rdata,
                   expect_data, $time);
        end
      end
      expect_valid <= 1'b0;
      if (re === 1'b1) begin
        expect_valid <= known[raddr];
        expect_data  <= model[raddr];
        if (we === 1'b1 && waddr == raddr && known[raddr]) begin
          two_port_collisions[shape]++;
          if (colliding) begin
            two_port_directed[shape]++;
          end
        end
        if (alternating && raddr == held_address && known[raddr]) begin
          two_port_followed[shape]++;
        end
      end
      if (we === 1'b1) begin
        model[waddr] <= wdata;
        known[waddr] <= 1'b1;
      end
      held_address <= we === 1'b1 ? int'(waddr) : -1;
    end
  end

  // ==========================================================================
  // RUN AND VERDICT
  // ==========================================================================
  initial begin
    int errors;
    running     = 1'b0;
    colliding   = 1'b0;
    alternating = 1'b0;
    repeat (4) @(posedge clk);
    running = 1'b1;
    repeat (CYCLES) @(posedge clk);
    running = 1'b0;
    repeat (4) @(posedge clk);

    colliding = 1'b1;
    repeat (COLLISION_CYCLES) @(posedge clk);
    colliding = 1'b0;
    repeat (4) @(posedge clk);

    alternating = 1'b1;
    repeat (COLLISION_CYCLES) @(posedge clk);
    alternating = 1'b0;
    repeat (4) @(posedge clk);

    errors = 0;
    for (int shape = 0; shape < ONE_PORT_SHAPES; shape++) begin
      $display(
          "ram_1p %0dx%0d, latency %0d, groups of %0d rows: %0d reads checked, %0d of the word written the cycle before, %0d errors",
          ONE_PORT_DEPTH[shape], ONE_PORT_WIDTH[shape], ONE_PORT_LATENCY[shape],
          ONE_PORT_GROUP[shape], one_port_checked[shape], one_port_followed[shape],
          one_port_errors[shape]);
      errors += one_port_errors[shape];
      if (one_port_checked[shape] < MIN_CHECKED
          || one_port_followed[shape] < COLLISION_CYCLES / 4) begin
        $display("ram_1p %0dx%0d: too few reads checked", ONE_PORT_DEPTH[shape],
                 ONE_PORT_WIDTH[shape]);
        errors++;
      end
    end
    for (int shape = 0; shape < TWO_PORT_SHAPES; shape++) begin
      $display(
          "ram_1r1w %0dx%0d in groups of %0d rows: %0d reads checked, %0d on the word being written (%0d in runs), %0d on the word written the cycle before, %0d errors",
          TWO_PORT_DEPTH[shape], TWO_PORT_WIDTH[shape], TWO_PORT_GROUP[shape],
          two_port_checked[shape], two_port_collisions[shape], two_port_directed[shape],
          two_port_followed[shape], two_port_errors[shape]);
      errors += two_port_errors[shape];
      if (two_port_checked[shape] < MIN_CHECKED || two_port_collisions[shape] == 0
          || two_port_directed[shape] < COLLISION_CYCLES / 2
          || two_port_followed[shape] < COLLISION_CYCLES / 4) begin
        $display("ram_1r1w %0dx%0d: too few reads or collisions checked", TWO_PORT_DEPTH[shape],
                 TWO_PORT_WIDTH[shape]);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
