// Header builder: the per-session header image RAM and the header of the
// frame being built. At activation we write the session's static header bytes
// and two partial checksums into three RAM words. A frame's header register is
// loaded from flops when its build starts, the image words are merged in over
// the next three cycles, and both checksums land before the builder reads them.
module gft_tx_header
  import gft_pkg::*;
  import gft_tx_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // The header needs the addresses and TTL of the global configuration, and
    // the kind, session, sequence, length and sum of the command
    input gft_global_cfg_t         regs_frame_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [31:0] regs_frame_us_count,
    input gft_session_cfg_t        sess_frame_cfg       [GFT_SESSIONS],
    input gft_session_op_t         sess_frame_op,
    input logic             [31:0] tcprx_frame_rcv_nxt  [GFT_SESSIONS],
    input logic             [31:0] tcprx_frame_ts_recent[GFT_SESSIONS],
    input logic             [15:0] rxbuf_frame_window   [GFT_SESSIONS],

    // Frame start
    input  logic           build_header_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gft_frame_cmd_t build_header_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           header_build_ts,
    output logic           header_build_vlan,

    // Header of the frame being built, frame byte i in hdr[i]
    output logic [   HDR_BYTES-1:0][7:0] header_build_bytes,
    output logic [            31:0]      header_frame_ack,
    output logic [            31:0]      header_frame_right_edge,
    output logic [GFT_SESSIONS-1:0]      header_check_image_ready
);

  localparam int unsigned IMAGE_BYTES = HDR_WORDS * GFT_WORD_BYTES;
  localparam int unsigned WORD_INDEX_W = $clog2(HDR_WORDS);
  localparam int unsigned PADDED_BYTES = (1 << WORD_INDEX_W) * GFT_WORD_BYTES;
  localparam int unsigned RAM_DEPTH = GFT_SESSIONS * HDR_WORDS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam logic [7:0] PROTO_TCP = 8'h06;
  localparam logic [7:0] FLAG_ACK = 8'h10;
  localparam logic [7:0] FLAG_PSH = 8'h08;

  /* verilator lint_off UNUSEDSIGNAL */
  // Session fields that reach the header
  gft_session_cfg_t        start_cfg;
  gft_session_cfg_t        act_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    ts;
  logic                    vlan;
  logic             [63:0] start_first;

  assign start_cfg = sess_frame_cfg[build_header_cmd.session];
  assign header_build_ts = start_cfg.ts_en;
  assign header_build_vlan = start_cfg.vlan_en;
  // The first word leaves the unit only from the header register. The frame
  // control merges it into the block after the start block, which is loaded
  // a cycle after the start at the earliest, so the word needs no path from
  // the build command straight to an output.
  assign start_first = {
    regs_frame_gcfg.local_mac[39:32],
    regs_frame_gcfg.local_mac[47:40],
    start_cfg.peer_mac[7:0],
    start_cfg.peer_mac[15:8],
    start_cfg.peer_mac[23:16],
    start_cfg.peer_mac[31:24],
    start_cfg.peer_mac[39:32],
    start_cfg.peer_mac[47:40]
  };

  // Dynamic values at the start
  logic [GFT_MSG_LEN_W-1:0] payload_length;
  logic [             15:0] tcp_length;
  logic [             15:0] total_length;
  logic [              7:0] flags;
  logic [             15:0] ip_id;

  always_comb begin
    payload_length = build_header_cmd.kind == GFT_FRAME_ACK ? '0 : build_header_cmd.length;
    tcp_length     = 16'd20 + (start_cfg.ts_en ? 16'd12 : 16'd0) + 16'(payload_length);
    total_length   = tcp_length + 16'd20;
    flags          = FLAG_ACK | (payload_length != '0 ? FLAG_PSH : 8'h00);
  end

  // Start pipeline
  logic [4:1] step;
  logic [GFT_SESSION_W-1:0] session;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step    <= '0;
      session <= '0;
      ts      <= 1'b0;
      vlan    <= 1'b0;
      ip_id   <= '0;
    end else begin
      // A new start cancels the steps of a frame that yielded
      step <= build_header_start ? 4'b0001 : {step[3:1], 1'b0};
      if (build_header_start) begin
        session <= build_header_cmd.session;
        ts      <= start_cfg.ts_en;
        vlan    <= start_cfg.vlan_en;
        ip_id   <= ip_id + 16'd1;
      end
    end
  end

  // Header image RAM
  logic                  image_read;
  logic [           1:0] image_word;
  logic [GFT_WORD_W-1:0] image_data;
  logic [RAM_ADDR_W-1:0] image_base;

  assign image_read = |step[3:1];
  assign image_word = step[1] ? 2'd0 : step[2] ? 2'd1 : 2'd2;
  assign image_base = RAM_ADDR_W'({session, 1'b0}) + RAM_ADDR_W'(session);

  // Activation writer
  logic                          act_seen;
  logic                          act_captured;
  logic                          act_summed;
  logic                          act_folding;
  logic [             19:0]      ip_raw;
  logic [             19:0]      tcp_raw;
  logic [              1:0]      act_word;
  logic [GFT_SESSION_W-1:0]      act_session;
  logic [             31:0]      act_local_ip;
  logic [             15:0]      ip_partial;
  logic [             15:0]      tcp_partial;
  logic [  IMAGE_BYTES-1:0][7:0] act_image;
  logic                          act_write;

  assign act_write = act_summed && !image_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_seen                 <= 1'b0;
      act_captured             <= 1'b0;
      act_summed               <= 1'b0;
      act_word                 <= '0;
      act_session              <= '0;
      act_cfg                  <= '0;
      act_local_ip             <= '0;
      ip_partial               <= '0;
      tcp_partial              <= '0;
      act_folding              <= 1'b0;
      ip_raw                   <= '0;
      tcp_raw                  <= '0;
      header_check_image_ready <= '0;
    end else begin
      if (sess_frame_op.valid && sess_frame_op.cmd == GFT_CMD_ACTIVATE) begin
        act_seen    <= 1'b1;
        act_session <= sess_frame_op.session;
        header_check_image_ready[sess_frame_op.session] <= 1'b0;
      end else begin
        act_seen <= 1'b0;
      end
      act_captured <= act_seen;
      if (act_seen) begin
        act_cfg                               <= sess_frame_cfg[act_session];
        act_local_ip                          <= regs_frame_gcfg.local_ip;
        header_check_image_ready[act_session] <= 1'b1;
      end
      act_folding <= act_captured;
      if (act_captured) begin
        ip_raw <= 20'h04500 + 20'h04000 + 20'(act_local_ip[31:16]) + 20'(act_local_ip[15:0])
                  + 20'(act_cfg.peer_ip[31:16]) + 20'(act_cfg.peer_ip[15:0]);
        tcp_raw <= 20'(act_local_ip[31:16]) + 20'(act_local_ip[15:0])
                   + 20'(act_cfg.peer_ip[31:16]) + 20'(act_cfg.peer_ip[15:0]) + 20'(PROTO_TCP)
                   + 20'(act_cfg.local_port) + 20'(act_cfg.peer_port)
                   + (act_cfg.ts_en ? 20'h0090b : 20'h00000);
      end
      if (act_folding) begin
        act_summed  <= 1'b1;
        act_word    <= '0;
        ip_partial  <= ones_fold(ip_raw);
        tcp_partial <= ones_fold(tcp_raw);
      end else if (act_write) begin
        // The word index stops at the last word, so it never leaves the image
        act_summed <= act_word != 2'(HDR_WORDS - 1);
        if (act_word != 2'(HDR_WORDS - 1)) begin
          act_word <= act_word + 2'd1;
        end
      end
    end
  end

  // Static image in the session layout; bytes 0 to 3 carry the partial sums
  always_comb begin
    int unsigned ip_at;
    int unsigned tcp_at;
    ip_at = IP_AT + (act_cfg.vlan_en ? VLAN_BYTES : 0);
    tcp_at = TCP_AT + (act_cfg.vlan_en ? VLAN_BYTES : 0);
    act_image = '0;
    act_image[0] = ip_partial[15:8];
    act_image[1] = ip_partial[7:0];
    act_image[2] = tcp_partial[15:8];
    act_image[3] = tcp_partial[7:0];
    for (int b = 0; b < 4; b++) begin
      act_image[ip_at+12+b] = act_local_ip[8*(3-b)+:8];
      act_image[ip_at+16+b] = act_cfg.peer_ip[8*(3-b)+:8];
    end
    act_image[tcp_at]    = act_cfg.local_port[15:8];
    act_image[tcp_at+1]  = act_cfg.local_port[7:0];
    act_image[tcp_at+2]  = act_cfg.peer_port[15:8];
    act_image[tcp_at+3]  = act_cfg.peer_port[7:0];
    act_image[tcp_at+12] = act_cfg.ts_en ? 8'h80 : 8'h50;
    if (act_cfg.ts_en) begin
      act_image[tcp_at+20] = 8'h01;
      act_image[tcp_at+21] = 8'h01;
      act_image[tcp_at+22] = 8'h08;
      act_image[tcp_at+23] = 8'h0a;
    end
  end

  // Word reads of the image go through a copy padded to a power of two, so
  // no index of the word width can read past its end.
  logic [PADDED_BYTES-1:0][7:0] act_padded;

  assign act_padded = {(8 * (PADDED_BYTES - IMAGE_BYTES))'(0), act_image};

  gft_ram_sp #(
      .WIDTH(GFT_WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_image_ram (
      .clk(clk),
      .en(image_read || act_write),
      .we(!image_read),
      .addr  (image_read ? image_base + RAM_ADDR_W'(image_word)
                       : RAM_ADDR_W'({act_session, 1'b0}) + RAM_ADDR_W'(act_session)
                         + RAM_ADDR_W'(act_word)),
      .wdata(act_padded[GFT_WORD_BYTES*act_word+:GFT_WORD_BYTES]),
      .rdata(image_data)
  );

  // A frame can start two cycles after its session's activation, before the
  // image is written, so words not yet written are taken from the activation
  // registers instead. Reads have the port, so no word is written while read.
  logic                  forward;
  logic [           1:0] forward_word;
  logic [GFT_WORD_W-1:0] image_word_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward      <= 1'b0;
      forward_word <= '0;
    end else begin
      forward      <= image_read && act_session == session
                      && (act_captured || act_folding || (act_summed && act_word <= image_word));
      forward_word <= image_word;
    end
  end

  assign image_word_data = forward ? act_padded[GFT_WORD_BYTES*forward_word+:GFT_WORD_BYTES]
                                   : image_data;

  // Checksum pipeline
  logic [31:0] seq;
  logic [31:0] ack;
  logic [15:0] window;
  logic [31:0] ts_value;
  logic [31:0] ts_echo;
  logic [15:0] length_word;
  logic [15:0] flags_word;
  logic [15:0] payload_sum;
  logic [15:0] ip_words;
  logic [15:0] ttl_id;
  logic [ 3:0] rcv_scale;
  logic [19:0] tcp_sum_a;
  logic [19:0] tcp_sum_b;
  logic [19:0] tcp_sum_c;
  logic [15:0] ip_sum;
  logic [19:0] tcp_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq         <= '0;
      ack         <= '0;
      window      <= '0;
      ts_value    <= '0;
      ts_echo     <= '0;
      length_word <= '0;
      flags_word  <= '0;
      payload_sum <= '0;
      ip_words    <= '0;
      ttl_id      <= '0;
      rcv_scale   <= '0;
      tcp_sum_a   <= '0;
      tcp_sum_b   <= '0;
      tcp_sum_c   <= '0;
      ip_sum      <= '0;
      tcp_sum     <= '0;
    end else begin
      if (build_header_start) begin
        seq         <= build_header_cmd.seq;
        ack         <= tcprx_frame_rcv_nxt[build_header_cmd.session];
        window      <= rxbuf_frame_window[build_header_cmd.session];
        ts_value    <= regs_frame_us_count;
        ts_echo     <= tcprx_frame_ts_recent[build_header_cmd.session];
        length_word <= tcp_length;
        flags_word  <= {start_cfg.ts_en ? 8'h80 : 8'h50, flags};
        payload_sum <= payload_length != '0 ? build_header_cmd.payload_sum : 16'h0000;
        ip_words    <= total_length;
        ttl_id      <= gft_ones_add({regs_frame_gcfg.ip_ttl, PROTO_TCP}, ip_id);
        rcv_scale   <= start_cfg.rcv_scale;
      end
      if (step[1]) begin
        tcp_sum_a <= 20'(seq[31:16]) + 20'(seq[15:0]) + 20'(ack[31:16]) + 20'(ack[15:0]);
        tcp_sum_b <= 20'(window) + 20'(flags_word) + 20'(length_word) + 20'(payload_sum);
        tcp_sum_c <= ts ? 20'(ts_value[31:16]) + 20'(ts_value[15:0])
                          + 20'(ts_echo[31:16]) + 20'(ts_echo[15:0]) : 20'd0;
        ip_sum <= gft_ones_add(ip_words, ttl_id);
      end
      if (step[2]) begin
        tcp_sum <= tcp_sum_a + tcp_sum_b + tcp_sum_c + 20'({image_word_data[23:16], image_word_data[31:24]});
      end
    end
  end

  assign header_frame_ack = ack;
  // Only a frame that ends in a terminate reports its edge for the ACK state,
  // and that is eight loads after its start at the earliest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_frame_right_edge <= '0;
    end else if (step[1]) begin
      header_frame_right_edge <= ack + (32'(window) << rcv_scale);
    end
  end

  // Header register
  logic [15:0] ip_checksum;
  logic [15:0] tcp_checksum;

  assign ip_checksum  = ~gft_ones_add(ip_sum, {image_word_data[7:0], image_word_data[15:8]});
  assign tcp_checksum = ~ones_fold(tcp_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_build_bytes <= '0;
    end else if (build_header_start) begin
      int unsigned ip_at;
      int unsigned tcp_at;
      logic [31:0] start_ack;
      logic [15:0] start_window;
      ip_at        = IP_AT + (start_cfg.vlan_en ? VLAN_BYTES : 0);
      tcp_at       = TCP_AT + (start_cfg.vlan_en ? VLAN_BYTES : 0);
      start_ack    = tcprx_frame_rcv_nxt[build_header_cmd.session];
      start_window = rxbuf_frame_window[build_header_cmd.session];
      header_build_bytes <= '0;
      for (int b = 0; b < 8; b++) begin
        header_build_bytes[b] <= start_first[8*b+:8];
      end
      header_build_bytes[8]  <= regs_frame_gcfg.local_mac[31:24];
      header_build_bytes[9]  <= regs_frame_gcfg.local_mac[23:16];
      header_build_bytes[10] <= regs_frame_gcfg.local_mac[15:8];
      header_build_bytes[11] <= regs_frame_gcfg.local_mac[7:0];
      if (start_cfg.vlan_en) begin
        header_build_bytes[12] <= 8'h81;
        header_build_bytes[14] <= start_cfg.vlan_tci[15:8];
        header_build_bytes[15] <= start_cfg.vlan_tci[7:0];
        header_build_bytes[16] <= 8'h08;
      end else begin
        header_build_bytes[12] <= 8'h08;
      end
      header_build_bytes[ip_at]   <= 8'h45;
      header_build_bytes[ip_at+2] <= total_length[15:8];
      header_build_bytes[ip_at+3] <= total_length[7:0];
      header_build_bytes[ip_at+4] <= ip_id[15:8];
      header_build_bytes[ip_at+5] <= ip_id[7:0];
      header_build_bytes[ip_at+6] <= 8'h40;
      header_build_bytes[ip_at+8] <= regs_frame_gcfg.ip_ttl;
      header_build_bytes[ip_at+9] <= PROTO_TCP;
      for (int b = 0; b < 4; b++) begin
        header_build_bytes[tcp_at+4+b] <= build_header_cmd.seq[8*(3-b)+:8];
        header_build_bytes[tcp_at+8+b] <= start_ack[8*(3-b)+:8];
        header_build_bytes[tcp_at+24+b] <= start_cfg.ts_en ? regs_frame_us_count[8*(3-b)+:8] : 8'h00;
        header_build_bytes[tcp_at+28+b] <= start_cfg.ts_en
            ? tcprx_frame_ts_recent[build_header_cmd.session][8*(3-b)+:8] : 8'h00;
      end
      header_build_bytes[tcp_at+13] <= flags;
      header_build_bytes[tcp_at+14] <= start_window[15:8];
      header_build_bytes[tcp_at+15] <= start_window[7:0];
    end else begin
      if (step[2]) begin
        for (int b = 24; b < 32; b++) begin
          header_build_bytes[b] <= header_build_bytes[b] | image_word_data[8*b+:8];
        end
        header_build_bytes[IP_AT+10+(vlan?VLAN_BYTES : 0)] <= ip_checksum[15:8];
        header_build_bytes[IP_AT+11+(vlan?VLAN_BYTES : 0)] <= ip_checksum[7:0];
      end
      if (step[3]) begin
        for (int b = 32; b < 64; b++) begin
          header_build_bytes[b] <= header_build_bytes[b] | image_word_data[8*(b-32)+:8];
        end
      end
      if (step[4]) begin
        for (int b = 64; b < HDR_BYTES; b++) begin
          header_build_bytes[b] <= header_build_bytes[b] | image_word_data[8*(b-64)+:8];
        end
        header_build_bytes[TCP_AT+16+(vlan?VLAN_BYTES : 0)] <= tcp_checksum[15:8];
        header_build_bytes[TCP_AT+17+(vlan?VLAN_BYTES : 0)] <= tcp_checksum[7:0];
      end
    end
  end

endmodule
