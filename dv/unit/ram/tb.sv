// One-port RAM bank unit testbench

module tb;

  localparam int WIDTH = 72;
  localparam int DEPTH = 64;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int RANDOM_CYCLES = 20_000;

  // Clock and reset
  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Device under test
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              keep;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  chw_ram_bank #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_bank (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_re   (re),
      .i_raddr(raddr),
      .i_keep (keep),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  // Reference model, written in request order
  logic [WIDTH-1:0] model     [DEPTH];
  logic [DEPTH-1:0] known;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  int               passed;
  int               failed;
  int               waits;
  int               holds;
  int               queued;
  int               cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Random data for a write
  function automatic logic [WIDTH-1:0] random_word();
    return {$urandom(), $urandom(), $urandom()};
  endfunction

  // Drive one cycle of requests, then check the read data that follows
  task automatic step(input bit read, input int read_addr, input bit hold, input bit write,
                      input int write_addr, input logic [WIDTH-1:0] write_data);
    re    = read;
    raddr = ADDR_W'(read_addr);
    keep  = hold;
    we    = write;
    waddr = ADDR_W'(write_addr);
    wdata = write_data;

    // Count the cases that the bank rule must handle
    if (write && (read || hold)) waits++;
    if (hold && u_bank.wait_r) holds++;
    if (write && !read && !hold && u_bank.wait_r) queued++;

    @(posedge clk);
    cycle++;

    // A read returns the word as it was before the write of its own cycle
    if (read) begin
      out_valid = known[read_addr];
      out_data  = model[read_addr];
    end else if (!hold) begin
      out_valid = 1'b0;
    end
    if (write) begin
      model[write_addr] = write_data;
      known[write_addr] = 1'b1;
    end

    #1;
    if (out_valid) begin
      check(rdata === out_data, $sformatf("read data %h, model %h", rdata, out_data));
    end
    re   = 1'b0;
    keep = 1'b0;
    we   = 1'b0;
  endtask

  // Idle cycles, in which waiting writes leave
  task automatic idle(input int cycles);
    repeat (cycles) step(0, 0, 0, 0, 0, '0);
  endtask

  // Read a word back alone and compare
  task automatic read_back(input int addr);
    step(1, addr, 0, 0, 0, '0);
    check(known[addr], $sformatf("word %0d read back before it was written", addr));
  endtask

  // Write every word once, with nothing else in the cycle
  task automatic fill();
    for (int a = 0; a < DEPTH; a++) begin
      step(0, 0, 0, 1, a, random_word());
    end
  endtask

  // Patterns that the line buffers make, each read back
  task automatic directed();
    $display("directed: read alone and write alone");
    fill();
    for (int a = 0; a < DEPTH; a++) read_back(a);

    $display("directed: a read and a write in one cycle, the write waits");
    step(1, 3, 0, 1, 9, random_word());
    check(u_bank.wait_r, "write did not wait behind the read");
    idle(1);
    check(!u_bank.wait_r, "waiting write did not leave in the free cycle");
    read_back(9);
    read_back(3);

    $display("directed: a read and a write of one word in one cycle");
    step(1, 12, 0, 1, 12, random_word());
    idle(1);
    read_back(12);

    $display("directed: reads in two cycles in a row while a write waits");
    step(1, 4, 0, 1, 20, random_word());
    step(1, 5, 0, 0, 0, '0);
    check(u_bank.wait_r, "write left in a cycle with a read");
    idle(1);
    read_back(20);

    $display("directed: a new write behind a waiting write");
    step(1, 6, 0, 1, 21, random_word());
    step(0, 0, 0, 1, 22, random_word());
    check(u_bank.wait_r, "second write did not wait behind the first");
    step(1, 21, 0, 0, 0, '0);
    idle(1);
    read_back(22);
    read_back(21);

    $display("directed: read data held while a write waits");
    step(1, 7, 0, 1, 7, random_word());
    step(0, 0, 1, 0, 0, '0);
    step(0, 0, 1, 0, 0, '0);
    check(u_bank.wait_r, "write left while the read data was held");
    idle(1);
    read_back(7);

    $display("directed: a write waits through a hold, then a new write queues behind it");
    step(1, 30, 0, 0, 0, '0);
    step(0, 0, 1, 1, 31, random_word());
    step(0, 0, 1, 0, 0, '0);
    step(0, 0, 0, 1, 33, random_word());
    check(u_bank.wait_r, "new write did not queue behind the held one");
    idle(1);
    read_back(31);
    read_back(33);

    // Bank 0 and slot 0 of the depthwise buffer at stride 2: columns 2t and 2t + 1 are read in
    // cycle t, while the fetch writes two rows of one column every two cycles
    $display("directed: depthwise stride-2 stream over a two-row fetch");
    for (int t = 0; t < 64; t++) begin
      int column;
      column = 100 + t / 2;
      step((2 * t) % 4 == 0, ((2 * t) / 4) % DEPTH, 0, (column % 4 == 0) && (t % 2 == 0),
           (column / 4) % DEPTH, random_word());
    end
    idle(2);
    for (int a = 25; a < 33; a++) read_back(a);

    // Bank 0 of a pooling quarter: the read stage takes column x + 1 while the write stage writes
    // column x, in rows of five columns, so a row end meets the next row's start in bank 0
    $display("directed: pooling rows of five columns with a stall");
    for (int p = 0; p < 40; p++) begin
      int written;
      int read;
      written = p % 5;
      read = (p + 1) % 5;
      step(read % 4 == 0, read / 4, 0, written % 4 == 0, written / 4, random_word());
      if (p == 17) begin
        step(0, 0, read % 4 == 0, 0, 0, '0);
      end
    end
    idle(2);
    read_back(0);
    read_back(1);
  endtask

  // Legal random traffic: no write finds the port taken with a write waiting, and no read takes
  // a word whose write still waits
  task automatic random_traffic();
    bit last_read;
    $display("random: %0d cycles of reads, holds and writes", RANDOM_CYCLES);
    last_read = 1'b0;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      bit read;
      bit hold;
      bit write;
      int ra;
      int wa;
      read  = ($urandom_range(0, 9) < 5);
      hold  = !read && last_read && ($urandom_range(0, 9) < 3);
      write = ($urandom_range(0, 9) < 5) && !((read || hold) && u_bank.wait_r);
      ra    = $urandom_range(0, DEPTH - 1);
      if (u_bank.wait_r && ADDR_W'(ra) == u_bank.wait_addr_r) begin
        ra = (ra + 1) % DEPTH;
      end
      wa = $urandom_range(0, DEPTH - 1);
      step(read, ra, hold, write, wa, random_word());
      last_read = read || hold;
    end
    idle(2);
    for (int a = 0; a < DEPTH; a++) read_back(a);
  endtask

  // Drive a write into a bank whose port is read while a write already waits
  task automatic collision();
    $display("collision: a write meets a read with a write already waiting");
    step(1, 1, 0, 1, 2, random_word());
    step(1, 3, 0, 1, 4, random_word());
    idle(2);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    waits = 0;
    holds = 0;
    queued = 0;
    cycle = 0;
    known = '0;
    out_valid = 1'b0;
    re = 1'b0;
    keep = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if ($test$plusargs("collide")) begin
      fill();
      collision();
    end else begin
      directed();
      random_traffic();
      $display(
          "bank rule: %0d writes met a read or hold, %0d waited through a hold, %0d queued behind a waiting write",
          waits, holds, queued);
      check(waits > 0 && holds > 0 && queued > 0, "a case of the bank rule was not reached");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
