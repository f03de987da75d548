// Feeder types and layer constants

package chw_feed_pkg;

  import chw_pkg::*;

  // Lane buffers and counters
  localparam int FETCH_DEPTH = 8;
  localparam int WPP_W = CH_W - 3;
  localparam int KWORDS_W = 15;
  localparam int POS_W = DIM_W + 2;
  localparam int KDIM_W = 3;
  localparam int OPS_W = KWORDS_W + 3;

  // Byte with its even parity bit
  typedef struct packed {
    logic       parity;
    logic [7:0] data;
  } pbyte_t;

  // Activation chain lane contents
  typedef struct packed {
    operand_ctrl_t ctrl;
    pbyte_t        operand;
  } act_chain_t;

  // Layer constants derived from the descriptor
  typedef struct packed {
    logic                        int4;
    logic                        odd4;
    logic [CH_W-1:0]             cbytes_m1;
    logic [WPP_W-1:0]            wpp_m1;
    logic [KDIM_W-1:0]           kh_m1;
    logic [KDIM_W-1:0]           kw_m1;
    logic [DIM_W-1:0]            in_h;
    logic [DIM_W-1:0]            in_w;
    logic [SPAD_WORD_ADDR_W-1:0] pitch_w;
    logic [SPAD_WORD_ADDR_W-1:0] row_pitch_w;
    pbyte_t                      pad;
    pbyte_t                      pad_masked;
    logic [KWORDS_W-1:0]         kwords_m1;
    logic [OPS_W-1:0]            ops_m1;
  } feed_layer_t;

  // Attach even parity to a byte
  function automatic pbyte_t with_parity(input logic [7:0] data);
    pbyte_t result;
    result.data   = data;
    result.parity = ^data;
    return result;
  endfunction

endpackage
