// Both line parsers with flat ports, index 0 is line A
module gft_feed_parse_harness
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Addresses and sessions
    input logic [31:0] local_ip,
    input logic [15:0] local_port,
    input logic [GFT_FEED_FEEDS-1:0][GFT_FEED_LINES-1:0][31:0] group,
    input logic [GFT_FEED_FEEDS-1:0][GFT_FEED_LINES-1:0][15:0] port,
    input logic [GFT_FEED_FEEDS-1:0][GFT_FEED_SESSION_W-1:0] session,

    // MAC beats, error flags are crc, runt, oversize and code from bit 0
    input logic [GFT_FEED_LINES-1:0]       beat_valid,
    input logic [GFT_FEED_LINES-1:0]       beat_sof,
    input logic [GFT_FEED_LINES-1:0]       beat_eof,
    input logic [GFT_FEED_LINES-1:0][ 7:0] beat_keep,
    input logic [GFT_FEED_LINES-1:0][63:0] beat_data,
    input logic [GFT_FEED_LINES-1:0][ 3:0] beat_error,

    // Route answers
    input logic [GFT_FEED_LINES-1:0]      route_valid,
    input logic [GFT_FEED_LINES-1:0][1:0] route_route,

    // Route requests
    output logic [GFT_FEED_LINES-1:0]                       request_valid,
    output logic [GFT_FEED_LINES-1:0][      GFT_FEED_W-1:0] request_feed,
    output logic [GFT_FEED_LINES-1:0]                       request_answer,
    output logic [GFT_FEED_LINES-1:0]                       request_session_ok,
    output logic [GFT_FEED_LINES-1:0][                 1:0] request_kind,
    output logic [GFT_FEED_LINES-1:0][  GFT_FEED_SEQ_W-1:0] request_seq,
    output logic [GFT_FEED_LINES-1:0][GFT_FEED_COUNT_W-1:0] request_count,
    output logic [GFT_FEED_LINES-1:0][  GFT_FEED_LEN_W-1:0] request_length,

    // Verdicts, payload words and host decisions
    output logic [GFT_FEED_LINES-1:0]       verdict_valid,
    output logic [GFT_FEED_LINES-1:0]       verdict_good,
    output logic [GFT_FEED_LINES-1:0]       out_valid,
    output logic [GFT_FEED_LINES-1:0]       out_sop,
    output logic [GFT_FEED_LINES-1:0]       out_eop,
    output logic [GFT_FEED_LINES-1:0][ 2:0] out_last_lane,
    output logic [GFT_FEED_LINES-1:0]       out_good,
    output logic [GFT_FEED_LINES-1:0][63:0] out_data,
    output logic [GFT_FEED_LINES-1:0]       store_valid,
    output logic [GFT_FEED_LINES-1:0]       store_sop,
    output logic [GFT_FEED_LINES-1:0]       store_eop,
    output logic [GFT_FEED_LINES-1:0][ 2:0] store_last_lane,
    output logic [GFT_FEED_LINES-1:0]       store_good,
    output logic [GFT_FEED_LINES-1:0][63:0] store_data,
    output logic [GFT_FEED_LINES-1:0]       host_valid,
    output logic [GFT_FEED_LINES-1:0]       host_keep,

    // feed packet, IP checksum, UDP checksum, length, to host from bit 4
    output logic [GFT_FEED_LINES-1:0][4:0] events
);

  gft_feed_cfg_t                           cfg;
  gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] feed_cfg;

  always_comb begin
    cfg = '0;
    cfg.local_ip = local_ip;
    cfg.local_port = local_port;
    for (int feed = 0; feed < GFT_FEED_FEEDS; feed++) begin
      feed_cfg[feed] = '0;
      feed_cfg[feed].group = group[feed];
      feed_cfg[feed].port = port[feed];
      feed_cfg[feed].session = session[feed];
    end
  end

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_line
    gft_rx_beat_t          beat;
    gft_feed_route_t       route;
    gft_feed_route_req_t   request;
    gft_feed_verdict_t     verdict;
    gft_feed_word_t        out_word;
    gft_feed_word_t        store_word;
    gft_feed_line_events_t line_events;

    always_comb begin
      beat              = '0;
      beat.sof          = beat_sof[line];
      beat.eof          = beat_eof[line];
      beat.keep         = beat_keep[line];
      beat.data         = beat_data[line];
      beat.err_crc      = beat_error[line][0];
      beat.err_runt     = beat_error[line][1];
      beat.err_oversize = beat_error[line][2];
      beat.err_code     = beat_error[line][3];
      route.valid       = route_valid[line];
      route.route       = gft_feed_route_e'(route_route[line]);
    end

    gft_feed_parse #(
        .LINE(line)
    ) u_parse (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .regs_parse_cfg        (cfg),
        .regs_parse_feed_cfg   (feed_cfg),
        .macrx_parse_valid     (beat_valid[line]),
        .macrx_parse_beat      (beat),
        .parse_decide_route_req(request),
        .decide_parse_route    (route),
        .parse_decide_verdict  (verdict),
        .parse_out_valid       (out_valid[line]),
        .parse_out_word        (out_word),
        .parse_store_valid     (store_valid[line]),
        .parse_store_word      (store_word),
        .parse_host_valid      (host_valid[line]),
        .parse_host_keep       (host_keep[line]),
        .parse_regs_events     (line_events)
    );

    always_comb begin
      request_valid[line] = request.valid;
      request_feed[line] = request.feed;
      request_answer[line] = request.answer;
      request_session_ok[line] = request.session_ok;
      request_kind[line] = request.kind;
      request_seq[line] = request.seq;
      request_count[line] = request.count;
      request_length[line] = request.length;
      verdict_valid[line] = verdict.valid;
      verdict_good[line] = verdict.good;
      out_sop[line] = out_word.sop;
      out_eop[line] = out_word.eop;
      out_last_lane[line] = out_word.last_lane;
      out_good[line] = out_word.good;
      out_data[line] = out_word.data;
      store_sop[line] = store_word.sop;
      store_eop[line] = store_word.eop;
      store_last_lane[line] = store_word.last_lane;
      store_good[line] = store_word.good;
      store_data[line] = store_word.data;
      events[line] = {
        line_events.parse_feed_packet,
        line_events.parse_ip_checksum_error,
        line_events.parse_udp_checksum_error,
        line_events.parse_length_error,
        line_events.parse_to_host
      };
    end
  end

endmodule
