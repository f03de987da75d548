// Parameter slot control

module chw_post_slots
  import chw_pkg::*;
#(
    parameter int N = ARRAY_DIM,
    parameter int USE_STAGES = 6,
    localparam int POS_W = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_start,
    input logic i_run,
    input logic i_last_seen,
    input logic [CH_W-1:0] i_c_out,

    // Head pixel and its acceptance
    input  logic            i_pix_valid,
    input  logic [CH_W-1:0] i_band_base,
    input  logic            i_accept,
    output logic [     1:0] o_hit,

    // Slot use by the pipeline stages up to the shift stage
    input logic [USE_STAGES-1:0] i_stage_valid,
    input logic [USE_STAGES-1:0] i_stage_slot,

    // Slots and loads
    input  logic [     1:0]           i_slot_valid,
    input  logic [     1:0][CH_W-1:0] i_slot_block,
    input  logic                      i_load_busy,
    output logic                      o_load,
    output logic                      o_load_slot,
    output logic [CH_W-1:0]           o_load_block
);

  logic            load_nxt;
  logic            load_slot_nxt;
  logic [CH_W-1:0] load_block_nxt;
  logic            load_r;
  logic            load_slot_r;
  logic [CH_W-1:0] load_block_r;
  logic [CH_W-1:0] cur_block_r;
  logic            cur_slot_r;
  logic            cur_valid_r;
  logic [CH_W-1:0] head_block;
  logic [     1:0] slot_busy;
  logic [  CH_W:0] next_block;
  logic            other_slot;
  logic            other_ready;

  // Find the head pixel's block of N channels
  assign head_block = i_band_base - CH_W'(POS_W'(i_band_base));

  // A slot chosen for a load is not hit, even before its valid bit falls
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      o_hit[s] = i_slot_valid[s] && (i_slot_block[s] == head_block) &&
                 !(load_r && (load_slot_r == 1'(s)));
    end
  end

  // Track slot use up to the shift stage
  always_comb begin
    slot_busy = '0;
    for (int k = 0; k < USE_STAGES; k++) begin
      if (i_stage_valid[k]) begin
        slot_busy[i_stage_slot[k]] = 1'b1;
      end
    end
  end

  // Remember the block of the last accepted pixel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      cur_valid_r <= 1'b0;
    end else if (i_accept) begin
      cur_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      cur_block_r <= head_block;
      cur_slot_r  <= o_hit[1];
    end
  end

  // Load the head block on a miss, else prefetch the next block
  assign next_block = {1'b0, cur_block_r} + (CH_W + 1)'(N);
  assign other_slot = !cur_slot_r;
  assign other_ready = i_slot_valid[other_slot] && (i_slot_block[other_slot] == next_block[CH_W-1:0]);

  always_comb begin
    load_nxt       = 1'b0;
    load_slot_nxt  = 1'b0;
    load_block_nxt = head_block;
    if (i_run && !i_load_busy && !load_r && !i_abort) begin
      if (i_pix_valid && (o_hit == '0)) begin
        load_nxt      = (slot_busy != 2'b11);
        load_slot_nxt = slot_busy[0];
      end else if (cur_valid_r && !i_last_seen && (next_block < {1'b0, i_c_out}) &&
                   !slot_busy[other_slot] && !other_ready && !(i_pix_valid && o_hit[other_slot])) begin
        load_nxt       = 1'b1;
        load_slot_nxt  = other_slot;
        load_block_nxt = next_block[CH_W-1:0];
      end
    end
  end

  // Register the load request to keep the hit compare off the loader setup path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      load_r <= 1'b0;
    end else begin
      load_r <= load_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_nxt) begin
      load_slot_r  <= load_slot_nxt;
      load_block_r <= load_block_nxt;
    end
  end

  assign o_load       = load_r;
  assign o_load_slot  = load_slot_r;
  assign o_load_block = load_block_r;

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pix_valid |-> !(&o_hit));
  a_load_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_nxt |-> !slot_busy[load_slot_nxt]);
`endif

endmodule
