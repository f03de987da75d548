// Scratchpad read lanes model for the feeder testbench

module tb_feed_spad
  import chw_pkg::*;
#(
    parameter int LANES = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic      [2*LANES-1:0] i_req_valid,
    input  spad_req_t [2*LANES-1:0] i_req,
    output logic      [2*LANES-1:0] o_req_ready,
    output logic      [2*LANES-1:0] o_rsp_valid,
    output spad_rsp_t [2*LANES-1:0] o_rsp
);

  localparam int MEM_WORDS = 1 << SPAD_WORD_ADDR_W;

  // Response in flight
  typedef struct packed {
    logic                        valid;
    logic [SPAD_WORD_ADDR_W-1:0] addr;
    logic [7:0]                  flip;
    logic                        poison;
  } flight_t;

  typedef struct {
    longint  due;
    flight_t entry;
  } pending_t;

  logic            [SPAD_DATA_W-1:0] mem                 [ MEM_WORDS];

  // Backpressure: 0 always ready, 1 random ready, 2 banks with round robin and background load
  int unsigned                       ready_mode = 0;
  int unsigned                       ready_percent = 100;
  int unsigned                       busy_percent = 0;
  int unsigned                       responses = 0;
  int                                flip_at = -1;
  int                                poison_at = -1;
  bit                                poison_all = 1'b0;
  logic            [            7:0] flip_mask = 8'h01;
  int unsigned                       handshakes = 0;
  longint unsigned                   stalls = 0;

  // Extra read latency of up to this many cycles per read, in order on each lane
  int unsigned                       extra_max = 0;
  longint                            cycle = 0;
  longint                            last_due            [   2*LANES];
  pending_t                          pending             [   2*LANES] [$];
  flight_t                           last                [   2*LANES];
  int unsigned                       bank_next           [SPAD_BANKS];

  // Map a word address to its bank
  function automatic int unsigned bank_of(input logic [SPAD_WORD_ADDR_W-1:0] addr);
    return int'(addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ addr[15:12]);
  endfunction

  // Read one byte of the image
  function automatic logic [7:0] read_byte(input logic [SPAD_BYTE_ADDR_W-1:0] addr);
    return mem[addr[SPAD_BYTE_ADDR_W-1:3]][8*addr[2:0]+:8];
  endfunction

  // Fill the image with random words
  task automatic randomize_image();
    for (int w = 0; w < MEM_WORDS; w++) begin
      mem[w] = {$urandom(), $urandom()};
    end
  endtask

  // Count the reads accepted and not yet answered
  function automatic int outstanding();
    int count;
    count = 0;
    for (int l = 0; l < 2 * LANES; l++) begin
      count += pending[l].size() + int'(last[l].valid);
    end
    return count;
  endfunction

  // Decide ready in the middle of each cycle from the requests of that cycle
  always @(negedge i_clk) begin
    logic [SPAD_BANKS-1:0] bank_busy;
    logic [2*LANES-1:0]    ready;
    ready = '0;
    case (ready_mode)
      0: ready = '1;
      1: begin
        for (int l = 0; l < 2 * LANES; l++) begin
          ready[l] = ($urandom_range(99) < ready_percent);
        end
      end
      default: begin
        for (int b = 0; b < SPAD_BANKS; b++) begin
          bank_busy[b] = ($urandom_range(99) < busy_percent);
        end
        for (int b = 0; b < SPAD_BANKS; b++) begin
          if (!bank_busy[b]) begin
            for (int k = 0; k < 2 * LANES; k++) begin
              int l;
              l = (int'(bank_next[b]) + k) % (2 * LANES);
              if (i_req_valid[l] && bank_of(i_req[l].addr) == b && !bank_busy[b]) begin
                ready[l]     = 1'b1;
                bank_busy[b] = 1'b1;
                bank_next[b] = (l + 1) % (2 * LANES);
              end
            end
          end
        end
      end
    endcase
    o_req_ready = ready;
  end

  // Return each read SPAD_RD_LATENCY cycles after its handshake, plus any extra delay
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < 2 * LANES; l++) begin
        pending[l].delete();
        last[l] <= '0;
        last_due[l] = 0;
      end
    end else begin
      for (int l = 0; l < 2 * LANES; l++) begin
        flight_t entry;
        entry = '0;
        if (i_req_valid[l] && !o_req_ready[l]) begin
          stalls++;
        end
        if (i_req_valid[l] && o_req_ready[l]) begin
          longint due;
          if (i_req[l].write) begin
            $error("feeder lane %0d issued a write", l);
          end
          entry.valid  = 1'b1;
          entry.addr   = i_req[l].addr;
          entry.flip   = (int'(handshakes) == flip_at) ? flip_mask : 8'h00;
          entry.poison = (int'(handshakes) == poison_at) || poison_all;
          handshakes++;
          due = cycle + SPAD_RD_LATENCY + longint'($urandom_range(extra_max));
          if (due <= last_due[l]) due = last_due[l] + 1;
          last_due[l] = due;
          pending[l].push_back('{due: due, entry: entry});
        end
      end
    end
    cycle = cycle + 1;
    if (i_rst_n) begin
      for (int l = 0; l < 2 * LANES; l++) begin
        if (pending[l].size() > 0 && pending[l][0].due == cycle) begin
          last[l] <= pending[l].pop_front().entry;
        end else begin
          last[l] <= '0;
        end
      end
    end
  end

  for (genvar l = 0; l < 2 * LANES; l++) begin : g_rsp
    always_comb begin
      logic [SPAD_DATA_W-1:0] data;
      data            = mem[last[l].addr];
      o_rsp_valid[l]  = last[l].valid;
      o_rsp[l].rdata  = data;
      o_rsp[l].poison = last[l].poison;
      for (int b = 0; b < 8; b++) begin
        o_rsp[l].parity[b] = (^data[8*b+:8]) ^ last[l].flip[b];
      end
    end
  end

endmodule
