// Types shared by the frame builder submodules
package gft_tx_frame_pkg;
  import gft_pkg::*;

  // Sizes
  localparam int unsigned LANES = 8;
  localparam int unsigned HDR_BYTES = 72;
  localparam int unsigned HDR_WORDS = 3;
  localparam int unsigned POS_W = 11;
  localparam int unsigned BLK_W = POS_W - 3;
  localparam int unsigned MIN_FRAME = 60;

  // Header layout
  localparam int unsigned HDR_BASE = 54;
  localparam int unsigned VLAN_BYTES = 4;
  localparam int unsigned TS_BYTES = 12;
  localparam int unsigned IP_AT = 14;
  localparam int unsigned TCP_AT = 34;

  // Pre-block with the marks the merge needs
  typedef struct packed {
    gft_preblock_t                    block;
    logic [LANES-1:0]                 late_lane;
    logic [LANES-1:0][GFT_LATE_W-1:0] late_field;
    logic [LANES-1:0]                 comp_lane;
    logic [GFT_LATE_FIELDS-1:0]       late_hit;    // fields due at this block
    logic                             term;        // terminate character in this block
    logic                             overflow;    // terminate in the block mac_tx adds
    logic [BLK_W-1:0]                 index;
  } entry_t;

  // Frame geometry in wire bytes from the start block lane 0
  typedef struct packed {
    gft_frame_kind_e  kind;
    logic             lane4;
    logic             probe;
    logic             tcp;
    logic [POS_W-1:0] payload_at;
    logic [POS_W-1:0] payload_end;
    logic [POS_W-1:0] frame_end;
  } geometry_t;

  // Late field placement for one order
  typedef struct packed {
    logic [GFT_LATE_FIELDS-1:0]            enable;
    logic [GFT_LATE_FIELDS-1:0][POS_W-1:0] first;
    logic [GFT_LATE_FIELDS-1:0][POS_W-1:0] last;
    logic [POS_W-1:0]                      comp_first;
  } placement_t;

  // Preamble bytes of a start block
  function automatic logic [63:0] start_preamble(input logic lane4);
    return lane4 ? {{3{GFT_PREAMBLE}}, 40'd0} : {GFT_SFD, {6{GFT_PREAMBLE}}, 8'h00};
  endfunction

  // Header length from the layout bits
  function automatic logic [6:0] header_length(input logic ts_en, input logic vlan_en);
    return 7'(HDR_BASE) + (vlan_en ? 7'(VLAN_BYTES) : 7'd0) + (ts_en ? 7'(TS_BYTES) : 7'd0);
  endfunction

  // One's complement fold of a wide sum
  function automatic logic [15:0] ones_fold(input logic [19:0] sum);
    logic [16:0] once;
    once = {1'b0, sum[15:0]} + {13'd0, sum[19:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

  function automatic logic [15:0] swap16(input logic [15:0] value);
    return {value[7:0], value[15:8]};
  endfunction

endpackage
