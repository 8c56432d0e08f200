// Receive parser of one line. We follow each MAC frame by its beat index, keep
// header beats 1 to 5 for the field checks and the feed match, and raise the
// route request in the cycle after the beat that holds the MoldUDP64 count.
// The UDP payload is realigned to lane 0 on its way into the delay FIFO, where
// it waits for the route answer, and the packet's last word leaves with the
// verdict once the UDP checksum and the MAC flags of the last beat are known.
module gft_feed_parse
  import gft_pkg::*;
  import gft_feed_pkg::*;
#(
    parameter int unsigned LINE = 0
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the unicast address, this line's groups and ports and the sessions are used
    input gft_feed_cfg_t                           regs_parse_cfg,
    input gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] regs_parse_feed_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         macrx_parse_valid,
    input gft_rx_beat_t macrx_parse_beat,

    output gft_feed_route_req_t parse_decide_route_req,
    input  gft_feed_route_t     decide_parse_route,
    output gft_feed_verdict_t   parse_decide_verdict,

    output logic           parse_out_valid,
    output gft_feed_word_t parse_out_word,
    output logic           parse_store_valid,
    output gft_feed_word_t parse_store_word,

    output logic parse_host_valid,
    output logic parse_host_keep,

    output gft_feed_line_events_t parse_regs_events
);

  localparam int unsigned INDEX_W = 8;
  localparam logic [INDEX_W-1:0] INDEX_MAX = '1;
  localparam int unsigned LANES = 8;
  localparam int unsigned HEADER_BEATS = 5;
  localparam int unsigned HEADER_BYTES = HEADER_BEATS * LANES;
  localparam int unsigned TAG_BYTES = 4;
  localparam int unsigned IP_BYTES = 20;
  localparam int unsigned UDP_HEADER_BYTES = 8;
  localparam int unsigned UDP_START = 34;
  localparam int unsigned END_W = 17;
  localparam int unsigned END_BEAT_W = END_W - 3;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] VERSION_IHL = 8'h45;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam logic [15:0] UDP_LENGTH_MIN = 16'(UDP_HEADER_BYTES + GFT_FEED_HEADER_BYTES);
  localparam logic [15:0] UDP_LENGTH_MAX = 16'(UDP_HEADER_BYTES + GFT_FEED_PAYLOAD_MAX);
  localparam logic [15:0] COUNT_HEARTBEAT = 16'h0000;

  // Beat positions. The payload starts in beat 5 at lane 2, or lane 6 with a tag.
  localparam logic [INDEX_W-1:0] TAG_BEAT = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] PAYLOAD_BEAT = INDEX_W'(5);
  localparam logic [INDEX_W-1:0] SESSION_BEAT = INDEX_W'(6);
  localparam logic [INDEX_W-1:0] COUNT_BEAT = INDEX_W'(7);
  localparam logic [INDEX_W-1:0] COUNT_BEAT_TAGGED = INDEX_W'(8);
  localparam logic [3:0] SHIFT = 4'd2;
  localparam logic [3:0] SHIFT_TAGGED = 4'd6;

  function automatic logic [3:0] keep_count(input logic [7:0] keep);
    logic [3:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      count = count + 4'(keep[lane]);
    end
    return count;
  endfunction

  function automatic logic [7:0] lanes_below(input logic [3:0] count);
    return 8'((9'd1 << count) - 9'd1);
  endfunction

  function automatic logic [GFT_FEED_W-1:0] lowest(input logic [GFT_FEED_FEEDS-1:0] set);
    logic [GFT_FEED_W-1:0] feed;
    feed = '0;
    for (int feed_index = GFT_FEED_FEEDS - 1; feed_index >= 0; feed_index--) begin
      if (set[feed_index]) begin
        feed = GFT_FEED_W'(feed_index);
      end
    end
    return feed;
  endfunction

  gft_rx_beat_t beat;
  logic [LANES-1:0][7:0] lane;

  assign beat = macrx_parse_beat;
  assign lane = beat.data;

  // Frame tracking. Beats outside a frame are ignored.
  logic               in_frame_q;
  logic [INDEX_W-1:0] index_q;
  logic               take;
  logic [INDEX_W-1:0] index;
  logic               frame_end;
  logic               any_end;
  logic               mac_error;

  assign take = macrx_parse_valid && (beat.sof || in_frame_q);
  assign index = beat.sof ? '0 : index_q;
  assign frame_end = take && beat.eof;
  assign any_end = macrx_parse_valid && beat.eof;
  assign mac_error = beat.err_crc || beat.err_runt || beat.err_oversize || beat.err_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      index_q    <= '0;
    end else if (take) begin
      in_frame_q <= !beat.eof;
      index_q    <= (index == INDEX_MAX) ? index : index + 1'b1;
    end
  end

  // Header beats and the previous beat
  logic [HEADER_BEATS-1:0][63:0] header_q;
  logic [HEADER_BYTES-1:0][ 7:0] header_byte;
  logic [            63:0]       previous_q;
  logic                          tag_now;
  logic                          tagged_q;

  assign header_byte = header_q;
  assign tag_now = {lane[4], lane[5]} == ETHERTYPE_VLAN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
      tagged_q <= 1'b0;
    end else if (take) begin
      for (int unsigned position = 0; position < HEADER_BEATS; position++) begin
        if (index == INDEX_W'(position + 1)) begin
          header_q[position] <= beat.data;
        end
      end
      if (index == TAG_BEAT) begin
        tagged_q <= tag_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      previous_q <= beat.data;
    end
  end

  // Header fields, by frame byte offset as if untagged
  function automatic logic [7:0] field8(input logic [HEADER_BYTES-1:0][7:0] bytes,
                                        input logic with_tag, input int unsigned offset);
    return with_tag ? bytes[offset+TAG_BYTES-LANES] : bytes[offset-LANES];
  endfunction

  function automatic logic [15:0] field16(input logic [HEADER_BYTES-1:0][7:0] bytes,
                                          input logic with_tag, input int unsigned offset);
    return {field8(bytes, with_tag, offset), field8(bytes, with_tag, offset + 1)};
  endfunction

  logic [15:0] ethertype;
  logic [ 7:0] version_ihl;
  logic [15:0] ip_length;
  logic [13:0] fragment;
  logic [ 7:0] protocol;
  logic [31:0] destination_ip;
  logic [15:0] destination_port;
  logic [15:0] udp_length;
  logic [15:0] udp_checksum;

  assign ethertype = field16(header_byte, tagged_q, 12);
  assign version_ihl = field8(header_byte, tagged_q, 14);
  assign ip_length = field16(header_byte, tagged_q, 16);
  assign fragment = 14'(field16(header_byte, tagged_q, 20));
  assign protocol = field8(header_byte, tagged_q, 23);
  assign destination_ip = {field16(header_byte, tagged_q, 30), field16(header_byte, tagged_q, 32)};
  assign destination_port = field16(header_byte, tagged_q, 36);
  assign udp_length = field16(header_byte, tagged_q, 38);
  assign udp_checksum = field16(header_byte, tagged_q, 40);

  // Header checks and address compares, registered every cycle. Each is
  // settled two cycles after the last header beat it reads, which is before
  // the count beat at the earliest.
  logic                      plain_q;
  logic                      length_ok_q;
  logic                      unicast_q;
  logic [GFT_FEED_FEEDS-1:0] group_match_q;
  logic                      zero_checksum_q;
  logic [              16:0] pseudo_q;
  logic [GFT_FEED_LEN_W-1:0] payload_length_q;
  logic [         END_W-1:0] udp_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_q          <= 1'b0;
      length_ok_q      <= 1'b0;
      unicast_q        <= 1'b0;
      group_match_q    <= '0;
      zero_checksum_q  <= 1'b0;
      pseudo_q         <= '0;
      payload_length_q <= '0;
      udp_end_q        <= '0;
    end else begin
      plain_q <= ethertype == ETHERTYPE_IPV4 && version_ihl == VERSION_IHL
                 && fragment == '0 && protocol == PROTOCOL_UDP;
      length_ok_q <= udp_length >= UDP_LENGTH_MIN && udp_length <= UDP_LENGTH_MAX
                     && 17'(udp_length) + 17'(IP_BYTES) <= 17'(ip_length);
      unicast_q <= destination_ip == regs_parse_cfg.local_ip
                   && destination_port == regs_parse_cfg.local_port;
      for (int unsigned feed = 0; feed < GFT_FEED_FEEDS; feed++) begin
        group_match_q[feed] <= destination_ip == regs_parse_feed_cfg[feed].group[LINE]
                               && destination_port == regs_parse_feed_cfg[feed].port[LINE];
      end
      zero_checksum_q  <= udp_checksum == '0;
      pseudo_q         <= 17'(udp_length) + 17'(PROTOCOL_UDP);
      payload_length_q <= GFT_FEED_LEN_W'(udp_length - 16'(UDP_HEADER_BYTES));
      udp_end_q        <= END_W'(udp_length) + END_W'(tagged_q ? UDP_START + TAG_BYTES : UDP_START);
    end
  end

  // Session compare on the session beat, wire order with the first byte on top
  logic [GFT_FEED_SESSION_W-1:0] session_wire;
  logic [    GFT_FEED_FEEDS-1:0] session_match_q;

  always_comb begin
    if (tagged_q) begin
      session_wire = {
        field16(header_byte, 1'b0, 46),
        lane[0],
        lane[1],
        lane[2],
        lane[3],
        lane[4],
        lane[5],
        lane[6],
        lane[7]
      };
    end else begin
      session_wire = {
        field16(header_byte, 1'b0, 42),
        field16(header_byte, 1'b0, 44),
        field16(header_byte, 1'b0, 46),
        lane[0],
        lane[1],
        lane[2],
        lane[3]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_match_q <= '0;
    end else if (take && index == SESSION_BEAT) begin
      for (int unsigned feed = 0; feed < GFT_FEED_FEEDS; feed++) begin
        session_match_q[feed] <= session_wire == regs_parse_feed_cfg[feed].session;
      end
    end
  end

  // Checksums. The UDP sum starts at the source address, so the pseudo-header
  // needs only the protocol and the UDP length on top.
  logic [7:0] ip_mask;
  logic [7:0] udp_mask;
  logic       ip_ok;
  logic       ip_ok_q;
  logic       udp_ok;

  always_comb begin
    ip_mask  = '0;
    udp_mask = '0;
    case (index)
      INDEX_W'(1): ip_mask = tag_now ? 8'h00 : 8'hc0;
      INDEX_W'(2): ip_mask = tagged_q ? 8'hfc : 8'hff;
      INDEX_W'(3): ip_mask = 8'hff;
      INDEX_W'(4): ip_mask = tagged_q ? 8'h3f : 8'h03;
      default: ip_mask = '0;
    endcase
    if (index == INDEX_W'(3)) begin
      udp_mask = tagged_q ? 8'hc0 : 8'hfc;
    end else if (index >= INDEX_W'(4) && index <= SESSION_BEAT) begin
      udp_mask = 8'hff;
    end else if (index > SESSION_BEAT) begin
      if (END_BEAT_W'(index) < udp_end_q[END_W-1:3]) begin
        udp_mask = 8'hff;
      end else if (END_BEAT_W'(index) == udp_end_q[END_W-1:3]) begin
        udp_mask = lanes_below({1'b0, udp_end_q[2:0]});
      end
    end
  end

  gft_feed_parse_sum #(
      .SUM_W(20)
  ) u_ip_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(take),
      .beat_first(beat.sof),
      .beat_data (beat.data),
      .beat_mask (ip_mask),
      .sum_extra ('0),
      .sum_ok    (ip_ok)
  );

  gft_feed_parse_sum #(
      .SUM_W(26)
  ) u_udp_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(take),
      .beat_first(beat.sof),
      .beat_data (beat.data),
      .beat_mask (udp_mask),
      .sum_extra (pseudo_q),
      .sum_ok    (udp_ok)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ip_ok_q <= 1'b0;
    end else begin
      ip_ok_q <= ip_ok;
    end
  end

  // Decision point: the count beat, or the frame end if that comes first
  logic                  decided_q;
  logic                  count_beat;
  logic                  count_in;
  logic                  decide_now;
  logic                  match_group;
  logic                  match_answer;
  logic                  matching;
  logic                  request_now;
  logic                  reject_now;
  logic                  ip_error_now;
  logic                  length_error_now;
  logic [GFT_FEED_W-1:0] group_feed;
  logic [GFT_FEED_W-1:0] answer_feed;
  logic [          15:0] count_value;
  logic [          63:0] sequence_value;

  assign count_beat = take && index == (tagged_q ? COUNT_BEAT_TAGGED : COUNT_BEAT);
  assign count_in = count_beat && (tagged_q ? beat.keep[1] : beat.keep[5]);
  assign decide_now = take && (beat.sof || !decided_q) && (count_beat || beat.eof);

  assign match_group = |group_match_q;
  assign match_answer = unicast_q && |session_match_q;
  assign matching = plain_q && (match_group || match_answer) && index >= COUNT_BEAT;
  assign request_now = decide_now && count_in && matching && ip_ok_q && length_ok_q;
  assign reject_now = decide_now && !request_now;
  assign ip_error_now = matching && !ip_ok_q;
  assign length_error_now = matching && ip_ok_q && !(count_in && length_ok_q);

  assign group_feed = lowest(group_match_q);
  assign answer_feed = lowest(session_match_q);
  assign count_value = tagged_q ? {lane[0], lane[1]} : {lane[4], lane[5]};
  assign sequence_value = tagged_q ? {previous_q[7:0], previous_q[15:8], previous_q[23:16],
                                      previous_q[31:24], previous_q[39:32], previous_q[47:40],
                                      previous_q[55:48], previous_q[63:56]}
                                   : {previous_q[39:32], previous_q[47:40], previous_q[55:48],
                                      previous_q[63:56], lane[0], lane[1], lane[2], lane[3]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
    end else if (take) begin
      decided_q <= beat.sof ? decide_now : decided_q || decide_now;
    end
  end

  // Route request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_decide_route_req <= '0;
    end else begin
      parse_decide_route_req.valid <= request_now;
      if (request_now) begin
        parse_decide_route_req.feed       <= match_group ? group_feed : answer_feed;
        parse_decide_route_req.answer     <= !match_group;
        parse_decide_route_req.session_ok <= !match_group || session_match_q[group_feed];
        parse_decide_route_req.seq        <= sequence_value;
        parse_decide_route_req.count      <= count_value;
        parse_decide_route_req.length     <= payload_length_q;
        if (count_value == COUNT_HEARTBEAT) begin
          parse_decide_route_req.kind <= GFT_FEED_PKT_HEARTBEAT;
        end else if (count_value == GFT_FEED_COUNT_END) begin
          parse_decide_route_req.kind <= GFT_FEED_PKT_END;
        end else begin
          parse_decide_route_req.kind <= GFT_FEED_PKT_DATA;
        end
      end
    end
  end

  // Outcome of the frame, read at its end
  logic matching_q;
  logic requested_q;
  logic ip_error_q;
  logic length_error_q;
  logic frame_matching;
  logic frame_requested;
  logic frame_ip_error;
  logic frame_length_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matching_q     <= 1'b0;
      requested_q    <= 1'b0;
      ip_error_q     <= 1'b0;
      length_error_q <= 1'b0;
    end else if (decide_now) begin
      matching_q     <= matching;
      requested_q    <= request_now;
      ip_error_q     <= ip_error_now;
      length_error_q <= length_error_now;
    end
  end

  assign frame_matching = decide_now ? matching : matching_q;
  assign frame_requested = decide_now ? request_now : requested_q;
  assign frame_ip_error = decide_now ? ip_error_now : ip_error_q;
  assign frame_length_error = decide_now ? length_error_now : length_error_q;

  // Payload words. left_q counts the payload bytes still to come.
  logic                  payload_q;
  logic           [15:0] left_q;
  logic           [ 3:0] shift;
  logic           [ 3:0] available;
  logic                  payload_beat;
  logic                  payload_ends;
  logic                  payload_short;
  logic           [ 3:0] used;
  logic                  low_push;
  gft_feed_word_t        low_word;
  gft_feed_word_t        high_word;
  logic                  high_due;
  logic                  spill_q;
  gft_feed_word_t        spill_word_q;

  assign shift = tagged_q ? SHIFT_TAGGED : SHIFT;
  assign available = beat.eof ? keep_count(beat.keep) : 4'(LANES);
  assign payload_beat = take && payload_q && index > PAYLOAD_BEAT;
  assign payload_ends = beat.eof || left_q <= 16'(available);
  assign payload_short = beat.eof && left_q > 16'(available);
  assign used = (left_q < 16'(available)) ? left_q[3:0] : available;
  assign low_push = payload_beat && !reject_now;
  assign high_due = payload_ends && used > shift;

  always_comb begin
    low_word = '0;
    low_word.sop = index == SESSION_BEAT;
    low_word.eop = payload_ends && !high_due;
    low_word.last_lane = low_word.eop ? 3'(4'(LANES) - shift + used - 4'd1) : 3'(LANES - 1);
    low_word.data      = tagged_q ? {beat.data[47:0], previous_q[63:48]}
                                  : {beat.data[15:0], previous_q[63:16]};
    if (low_word.eop) begin
      for (int unsigned byte_lane = 0; byte_lane < LANES; byte_lane++) begin
        if (3'(byte_lane) > low_word.last_lane) begin
          low_word.data[8*byte_lane+:8] = 8'h00;
        end
      end
    end

    high_word           = '0;
    high_word.eop       = 1'b1;
    high_word.last_lane = 3'(used - shift - 4'd1);
    high_word.data      = tagged_q ? {48'h0, beat.data[63:48]} : {16'h0, beat.data[63:16]};
    for (int unsigned byte_lane = 0; byte_lane < LANES; byte_lane++) begin
      if (3'(byte_lane) > high_word.last_lane) begin
        high_word.data[8*byte_lane+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= 1'b0;
      left_q    <= '0;
      spill_q   <= 1'b0;
    end else begin
      spill_q <= low_push && high_due;
      if (take) begin
        if (index == PAYLOAD_BEAT) begin
          payload_q <= plain_q && !beat.eof;
          left_q    <= (tagged_q ? {lane[2], lane[3]} : udp_length) - 16'(UDP_HEADER_BYTES)
                       - 16'(LANES) + 16'(shift);
        end else if (payload_beat) begin
          payload_q <= !payload_ends && !reject_now;
          left_q    <= left_q - 16'(LANES);
        end else begin
          payload_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (low_push && high_due) begin
      spill_word_q <= high_word;
    end
  end

  // Verdict, one cycle after the frame end when the UDP sum is complete
  logic verdict_due_q;
  logic verdict_mac_error_q;
  logic verdict_short_q;
  logic verdict_good;
  logic udp_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_due_q       <= 1'b0;
      verdict_mac_error_q <= 1'b0;
      verdict_short_q     <= 1'b0;
    end else begin
      verdict_due_q <= frame_end && frame_requested;
      if (frame_end) begin
        verdict_mac_error_q <= mac_error;
        verdict_short_q     <= payload_beat && payload_short;
      end
    end
  end

  assign verdict_good = !verdict_mac_error_q && !verdict_short_q && (zero_checksum_q || udp_ok);
  assign udp_error = verdict_due_q && !verdict_mac_error_q && !verdict_short_q && !zero_checksum_q
                     && !udp_ok;

  gft_feed_parse_delay u_delay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .word_push           (low_push || spill_q),
      .word_in             (spill_q ? spill_word_q : low_word),
      .packet_accept       (request_now),
      .packet_drop         (reject_now),
      .decide_parse_route  (decide_parse_route),
      .verdict_push        (verdict_due_q),
      .verdict_good        (verdict_good),
      .parse_out_valid     (parse_out_valid),
      .parse_out_word      (parse_out_word),
      .parse_store_valid   (parse_store_valid),
      .parse_store_word    (parse_store_word),
      .parse_decide_verdict(parse_decide_verdict)
  );

  // Host decision for every frame end, orphans included, and the events
  logic keep_now;

  assign keep_now = frame_end && !mac_error && !frame_matching;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_host_valid  <= 1'b0;
      parse_host_keep   <= 1'b0;
      parse_regs_events <= '0;
    end else begin
      parse_host_valid                           <= any_end;
      parse_host_keep                            <= keep_now;
      parse_regs_events                          <= '0;
      parse_regs_events.parse_feed_packet        <= request_now;
      parse_regs_events.parse_ip_checksum_error  <= frame_end && !mac_error && frame_ip_error;
      parse_regs_events.parse_length_error       <= frame_end && !mac_error && frame_length_error;
      parse_regs_events.parse_udp_checksum_error <= udp_error;
      parse_regs_events.parse_to_host            <= keep_now;
    end
  end

endmodule
