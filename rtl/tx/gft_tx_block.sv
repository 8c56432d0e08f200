// Block builder: turns the frame's header and payload chunks into wire-lane
// pre-blocks, one per cycle while the pre-block FIFO has room. Positions are
// counted in wire bytes from lane 0 of the start block, so the start lane, the
// header length and the payload offset are all plain thresholds per block. The
// start block and the block after it are pushed together when a build starts.
module gft_tx_block
  import gft_pkg::*;
  import gft_tx_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame start and stop
    input logic               frame_block_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the kind, probe and length of the command, and the field places of
    // the descriptor, are used here
    input gft_frame_cmd_t     frame_block_cmd,
    input logic               frame_block_lane4,
    input gft_template_desc_t frame_block_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               frame_block_host_lane4,
    input logic               frame_block_stop,

    // Header
    input logic                      header_build_ts,
    input logic                      header_build_vlan,
    input logic [HDR_BYTES-1:0][7:0] header_build_bytes,

    // Payload chunks
    input  logic        fetch_build_valid,
    input  logic [63:0] fetch_build_data,
    input  logic        fetch_build_last,
    input  logic [ 7:0] fetch_build_keep,
    output logic        build_fetch_take,

    // Pre-block FIFO
    input  logic          [2:0] frame_block_room,
    output logic                block_frame_push,
    output entry_t              block_frame_entry,
    output logic                block_frame_push_second,
    output entry_t              block_frame_entry_second,
    output geometry_t           block_frame_geometry
);

  // The header window of block b starts at byte 4 * quad, and extended is
  // sized for every quad value so that no read runs past its end.
  localparam int unsigned QUAD_W = 5;
  localparam int unsigned QUAD_LAST = 20;
  localparam int unsigned EXT_BYTES = 4 * ((1 << QUAD_W) - 1) + 8;
  localparam logic [POS_W-1:0] MIN_FRAME_POS = POS_W'(MIN_FRAME);

  // Geometry of the new frame
  geometry_t start_geometry;
  placement_t start_placement;
  logic [6:0] start_header;

  always_comb begin
    start_geometry = '0;
    start_geometry.kind = frame_block_cmd.kind;
    start_geometry.lane4 = frame_block_lane4;
    start_geometry.probe = frame_block_cmd.probe;
    start_geometry.tcp = frame_block_cmd.kind != GFT_FRAME_HOST;
    start_header = start_geometry.tcp ? header_length(header_build_ts, header_build_vlan) : 7'd0;
    start_geometry.payload_at = (frame_block_lane4 ? POS_W'(12) : POS_W'(8)) + POS_W'(start_header);
    start_geometry.payload_end = '1;
    start_geometry.frame_end = '1;
  end

  // Build state
  logic                   active;
  logic                   done;
  logic                   host_end_known;
  logic       [BLK_W-1:0] block;
  geometry_t              geometry;
  placement_t             placement;
  logic       [     63:0] hold;
  logic       [POS_W-1:0] host_bytes;

  // A host frame takes its lane from the frame control until its first
  // block after the start is built.
  logic             lane_open;
  logic             lane4;
  logic [POS_W-1:0] payload_at;

  always_comb begin
    lane_open  = geometry.kind == GFT_FRAME_HOST && block == BLK_W'(1);
    lane4      = lane_open ? frame_block_host_lane4 : geometry.lane4;
    payload_at = geometry.payload_at;
    if (lane_open) begin
      payload_at = frame_block_host_lane4 ? POS_W'(12) : POS_W'(8);
    end
  end

  assign block_frame_geometry = geometry;

  // The frame end is first needed at block 8, so we work it out one cycle
  // after the start from registered values.
  logic                     length_due;
  logic [GFT_MSG_LEN_W-1:0] payload_length;
  logic [        POS_W-1:0] tcp_payload_end;
  logic [        POS_W-1:0] tcp_frame_end;

  always_comb begin
    logic [POS_W-1:0] header_end;
    logic [POS_W-1:0] minimum_end;
    header_end      = geometry.payload_at;
    minimum_end     = (geometry.lane4 ? POS_W'(12) : POS_W'(8)) + MIN_FRAME_POS;
    tcp_payload_end = header_end + POS_W'(payload_length);
    tcp_frame_end   = tcp_payload_end < minimum_end ? minimum_end : tcp_payload_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_due     <= 1'b0;
      payload_length <= '0;
    end else begin
      length_due <= frame_block_start && frame_block_cmd.kind != GFT_FRAME_HOST;
      if (frame_block_start) begin
        payload_length <= frame_block_cmd.kind == GFT_FRAME_ACK ? '0 : frame_block_cmd.length;
      end
    end
  end

  // Late field places, one cycle after the start from registered values
  logic               placement_due;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the field places of the descriptor are kept
  gft_template_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    start_placement = '0;
    start_placement.enable = desc.late_en;
    for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
      start_placement.first[i] = geometry.payload_at + POS_W'(desc.late_offset[i]);
      start_placement.last[i]  = start_placement.first[i] + POS_W'(desc.late_size[i]) - POS_W'(1);
    end
    start_placement.comp_first = geometry.payload_at + POS_W'(desc.comp_offset);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placement     <= '0;
      placement_due <= 1'b0;
      desc          <= '0;
    end else if (frame_block_start) begin
      placement     <= '0;
      placement_due <= frame_block_cmd.kind == GFT_FRAME_ORDER;
      desc          <= frame_block_desc;
    end else begin
      placement_due <= 1'b0;
      if (placement_due) begin
        placement <= start_placement;
      end
    end
  end

  // Lanes at or past a wire position in this block
  function automatic logic [LANES-1:0] at_or_after(input logic [POS_W-1:0] position,
                                                   input logic [BLK_W-1:0] index);
    logic [LANES-1:0] lanes;
    for (int j = 0; j < LANES; j++) begin
      lanes[j] = {index, 3'(j)} >= position;
    end
    return lanes;
  endfunction

  // Host frame end, known once the last word is taken
  logic             host_last_now;
  logic [POS_W-1:0] host_length_now;
  logic [POS_W-1:0] payload_end;
  logic [POS_W-1:0] frame_end;

  always_comb begin
    logic [3:0] kept;
    logic [POS_W-1:0] padded;
    kept = '0;
    for (int j = 0; j < LANES; j++) begin
      kept = kept + 4'(fetch_build_keep[j]);
    end
    host_length_now = host_bytes + POS_W'(kept);
    host_last_now   = geometry.kind == GFT_FRAME_HOST && !host_end_known && fetch_build_valid
                      && fetch_build_last && build_fetch_take;
    padded = host_length_now < MIN_FRAME_POS ? MIN_FRAME_POS : host_length_now;
    if (host_last_now) begin
      payload_end = payload_at + host_length_now;
      frame_end   = payload_at + padded;
    end else begin
      payload_end = geometry.payload_end;
      frame_end   = geometry.frame_end;
    end
  end

  // Chunk needs of this block
  logic [BLK_W-1:0] first_payload_block;
  logic             needs_chunk;
  logic             can_build;

  assign first_payload_block = payload_at[POS_W-1:3];

  always_comb begin
    logic [POS_W-1:0] chunk_start;
    chunk_start = {block, 3'd0} + POS_W'(payload_at[2:0]);
    if (geometry.kind == GFT_FRAME_HOST) begin
      needs_chunk = block >= first_payload_block && !host_end_known;
    end else begin
      needs_chunk = block >= first_payload_block && chunk_start < geometry.payload_end;
    end
  end

  // A stop in this cycle does not gate the build, because the FIFO drops
  // what is pushed with it and the stop comes late in the cycle.
  assign can_build = active && !done && frame_block_room != '0
                     && (!needs_chunk || fetch_build_valid);
  assign build_fetch_take = can_build && needs_chunk;

  // Header window of this block. Block 0 is never built, and blocks past 10
  // hold no header bytes.
  logic [QUAD_W-1:0] header_quad;

  always_comb begin
    if (block > BLK_W'(10)) begin
      header_quad = 5'(QUAD_LAST);
    end else if (block == '0) begin
      header_quad = '0;
    end else begin
      header_quad = 5'(block) + 5'(block) - 5'd1 - (lane4 ? 5'd1 : 5'd0);
    end
  end

  // Block contents
  entry_t                      entry;
  logic   [EXT_BYTES-1:0][7:0] extended;
  logic   [        127:0]      pair;
  logic   [         63:0]      header_window;
  logic   [         63:0]      payload_window;

  always_comb begin
    logic [LANES-1:0] past_preamble;
    logic [LANES-1:0] past_header;
    logic [LANES-1:0] past_payload;
    logic [LANES-1:0] past_frame;
    logic [LANES-1:0] past_sfd;
    logic [BLK_W-1:0] end_block;
    logic [POS_W-1:0] last_byte;

    extended = '0;
    for (int b = 0; b < HDR_BYTES; b++) begin
      extended[b+4] = header_build_bytes[b];
    end
    header_window = extended[4*header_quad+:8];

    pair = {fetch_build_data, hold};
    payload_window = pair[8*(8-payload_at[2:0])+:64];

    past_sfd = at_or_after(lane4 ? POS_W'(11) : POS_W'(7), block);
    past_preamble = at_or_after(lane4 ? POS_W'(12) : POS_W'(8), block);
    past_header = at_or_after(payload_at, block);
    past_payload = at_or_after(payload_end, block);
    past_frame = at_or_after(frame_end, block);
    last_byte = frame_end - POS_W'(1);
    end_block = last_byte[POS_W-1:3];

    entry = '0;
    entry.index = block;
    entry.block.crc_mask = past_preamble & ~past_frame;
    entry.block.start_lane4 = lane4;
    entry.block.eof = end_block == block;
    entry.block.last_lane = last_byte[2:0];
    for (int j = 0; j < LANES; j++) begin
      if (!past_preamble[j]) begin
        entry.block.data[8*j+:8] = past_sfd[j] ? GFT_SFD : GFT_PREAMBLE;
      end else if (!past_header[j]) begin
        entry.block.data[8*j+:8] = header_window[8*j+:8];
      end else if (!past_payload[j]) begin
        entry.block.data[8*j+:8] = payload_window[8*j+:8];
      end else begin
        entry.block.data[8*j+:8] = 8'h00;
      end
    end
    entry.term     = entry.block.eof && last_byte[2:0] <= 3'd2;
    entry.overflow = entry.block.eof && last_byte[2:0] > 3'd2;

    // Late and compensation marks
    for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
      logic [LANES-1:0] lanes;
      lanes = at_or_after(placement.first[i],
                          block) & ~at_or_after(placement.last[i] + POS_W'(1), block);
      if (placement.enable[i]) begin
        for (int j = 0; j < LANES; j++) begin
          if (lanes[j]) begin
            entry.late_lane[j]  = 1'b1;
            entry.late_field[j] = GFT_LATE_W'(i);
          end
        end
        entry.late_hit[i] = |lanes;
      end
    end
    if (geometry.kind == GFT_FRAME_ORDER) begin
      entry.comp_lane = at_or_after(placement.comp_first,
                                    block) & ~at_or_after(placement.comp_first + POS_W'(2), block);
    end

    // The compensation value needs every late word, so a block with
    // compensation bytes is due for every field, wherever the field lies.
    if (entry.comp_lane != '0) begin
      entry.late_hit = entry.late_hit | placement.enable;
    end
  end

  // Start block and the block after it. The header bytes of the second block
  // are left zero here, because the header unit has them only from the cycle
  // after the start. The frame control merges them in at the FIFO head.
  always_comb begin
    block_frame_entry_second                   = '0;
    block_frame_entry_second.index             = BLK_W'(1);
    block_frame_entry_second.block.start_lane4 = frame_block_lane4;
    if (frame_block_lane4) begin
      block_frame_entry_second.block.data     = {32'h0, GFT_SFD, {3{GFT_PREAMBLE}}};
      block_frame_entry_second.block.crc_mask = 8'hf0;
    end else begin
      block_frame_entry_second.block.data     = '0;
      block_frame_entry_second.block.crc_mask = 8'hff;
    end
  end

  // Start block, preamble only
  gft_preblock_t start_block;

  always_comb begin
    start_block = '0;
    start_block.sof = 1'b1;
    start_block.start_lane4 = frame_block_lane4;
    start_block.data = start_preamble(frame_block_lane4);
  end

  always_comb begin
    block_frame_entry = entry;
    if (frame_block_start) begin
      block_frame_entry       = '0;
      block_frame_entry.block = start_block;
    end
  end

  assign block_frame_push        = frame_block_start || can_build;
  assign block_frame_push_second = frame_block_start && frame_block_cmd.kind != GFT_FRAME_HOST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active         <= 1'b0;
      done           <= 1'b0;
      host_end_known <= 1'b0;
      block          <= '0;
      geometry       <= '0;
      hold           <= '0;
      host_bytes     <= '0;
    end else if (frame_block_start) begin
      active         <= 1'b1;
      done           <= 1'b0;
      host_end_known <= 1'b0;
      block          <= frame_block_cmd.kind == GFT_FRAME_HOST ? BLK_W'(1) : BLK_W'(2);
      geometry       <= start_geometry;
      host_bytes     <= '0;
    end else if (length_due) begin
      // A stop only clears the build; what else changes in its cycle is
      // overwritten by the next start.
      if (frame_block_stop) begin
        active <= 1'b0;
      end
      geometry.payload_end <= tcp_payload_end;
      geometry.frame_end   <= tcp_frame_end;
      if (can_build) begin
        block <= block + BLK_W'(1);
      end
    end else begin
      if (frame_block_stop) begin
        active <= 1'b0;
      end
      if (can_build) begin
        block <= block + BLK_W'(1);
        if (entry.block.eof) begin
          done <= 1'b1;
        end
        if (lane_open) begin
          geometry.lane4      <= lane4;
          geometry.payload_at <= payload_at;
        end
        if (build_fetch_take) begin
          hold       <= fetch_build_data;
          host_bytes <= host_bytes + POS_W'(8);
        end
        if (host_last_now) begin
          host_end_known       <= 1'b1;
          geometry.payload_end <= payload_end;
          geometry.frame_end   <= frame_end;
        end
      end
    end
  end

endmodule
