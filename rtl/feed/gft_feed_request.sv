// Retransmission request frames. A request from the decision unit is held
// with a copy of the request settings and the feed's session, both checksums
// are summed over four pipeline stages, and the frame is then offered to one
// line's transmitter a word per cycle. The line follows the attempt's parity
// and steps away from a line in fault while the other line is clear.
module gft_feed_request
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only some fields of these structs are used here
    input  gft_feed_cfg_t                             regs_request_cfg,
    input  gft_feed_feed_cfg_t   [GFT_FEED_FEEDS-1:0] regs_request_feed_cfg,
    input  gft_link_t            [GFT_FEED_LINES-1:0] pcsrx_request_link,
    input  gft_feed_request_t                         decide_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      request_decide_ready,
    output logic                 [GFT_FEED_LINES-1:0] request_tx_valid,
    output gft_feed_frame_word_t [GFT_FEED_LINES-1:0] request_tx_word,
    input  logic                 [GFT_FEED_LINES-1:0] tx_request_ready
);

  localparam int unsigned LANES = 8;
  localparam int unsigned FRAME_BYTES_MAX = 66;
  localparam int unsigned FRAME_WORDS_MAX = (FRAME_BYTES_MAX + LANES - 1) / LANES;
  localparam int unsigned INDEX_W = $clog2(FRAME_WORDS_MAX);
  localparam int unsigned BUILD_STAGES = 4;
  localparam int unsigned BUILD_W = $clog2(BUILD_STAGES);

  // Frame constants
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] IP_VERSION_TOS = 16'h4500;
  localparam logic [15:0] IP_TOTAL_LENGTH = 16'd48;
  localparam logic [15:0] IP_IDENTIFICATION = 16'h0000;
  localparam logic [15:0] IP_FLAGS_DF = 16'h4000;
  localparam logic [7:0] IP_TTL = 8'd64;
  localparam logic [7:0] IP_PROTOCOL_UDP = 8'd17;
  localparam logic [15:0] UDP_LENGTH = 16'd28;

  // Sums of the constant header words
  localparam logic [15:0] IP_CONSTANT_SUM =
      IP_VERSION_TOS + IP_TOTAL_LENGTH + IP_IDENTIFICATION + IP_FLAGS_DF + {IP_TTL, IP_PROTOCOL_UDP};
  localparam logic [15:0] UDP_CONSTANT_SUM = {8'h00, IP_PROTOCOL_UDP} + UDP_LENGTH + UDP_LENGTH;

  // Last word of a frame without and with the 802.1Q tag
  localparam logic [INDEX_W-1:0] LAST_INDEX_PLAIN = 4'd7;
  localparam logic [INDEX_W-1:0] LAST_INDEX_VLAN = 4'd8;
  localparam logic [7:0] LAST_KEEP_PLAIN = 8'h3f;
  localparam logic [7:0] LAST_KEEP_VLAN = 8'h03;

  // Words summed by the UDP checksum: pseudo-header addresses, ports,
  // session, sequence number, count and one word of constants
  localparam int unsigned UDP_WORDS = 17;
  localparam int unsigned UDP_GROUPS = 5;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_BUILD,
    PHASE_SEND
  } phase_e;

  typedef struct packed {
    logic [47:0]                   server_mac;
    logic [47:0]                   local_mac;
    logic                          vlan_enable;
    logic [11:0]                   vlan_id;
    logic [31:0]                   local_ip;
    logic [31:0]                   server_ip;
    logic [15:0]                   local_port;
    logic [15:0]                   server_port;
    logic [GFT_FEED_SESSION_W-1:0] session;
    logic [GFT_FEED_SEQ_W-1:0]     seq;
    logic [GFT_FEED_COUNT_W-1:0]   count;
    logic                          line;
  } held_t;

  // Accept
  phase_e                      phase;
  phase_e                      phase_next;
  held_t                       held;
  logic                        accept;
  logic                        preferred_line;
  logic                        chosen_line;
  logic   [GFT_FEED_LINES-1:0] line_fault;

  assign accept = decide_request.valid && request_decide_ready;

  always_comb begin
    for (int unsigned line = 0; line < GFT_FEED_LINES; line++) begin
      line_fault[line] = pcsrx_request_link[line].local_fault
                         || pcsrx_request_link[line].remote_fault;
    end
    preferred_line = regs_request_cfg.request_line ^ decide_request.attempt[0];
    if (line_fault[preferred_line] && !line_fault[!preferred_line]) begin
      chosen_line = !preferred_line;
    end else begin
      chosen_line = preferred_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else if (accept) begin
      held.server_mac  <= regs_request_cfg.server_mac;
      held.local_mac   <= regs_request_cfg.local_mac;
      held.vlan_enable <= regs_request_cfg.vlan_enable;
      held.vlan_id     <= regs_request_cfg.vlan_id;
      held.local_ip    <= regs_request_cfg.local_ip;
      held.server_ip   <= regs_request_cfg.server_ip;
      held.local_port  <= regs_request_cfg.local_port;
      held.server_port <= regs_request_cfg.server_port;
      held.session     <= regs_request_feed_cfg[decide_request.feed].session;
      held.seq         <= decide_request.seq;
      held.count       <= decide_request.count;
      held.line        <= chosen_line;
    end
  end

  // Checksum words
  logic [UDP_WORDS-1:0][15:0] udp_words;

  always_comb begin
    udp_words[0]  = held.local_ip[31:16];
    udp_words[1]  = held.local_ip[15:0];
    udp_words[2]  = held.server_ip[31:16];
    udp_words[3]  = held.server_ip[15:0];
    udp_words[4]  = held.local_port;
    udp_words[5]  = held.server_port;
    udp_words[6]  = UDP_CONSTANT_SUM;
    udp_words[7]  = held.session[79:64];
    udp_words[8]  = held.session[63:48];
    udp_words[9]  = held.session[47:32];
    udp_words[10] = held.session[31:16];
    udp_words[11] = held.session[15:0];
    udp_words[12] = held.seq[63:48];
    udp_words[13] = held.seq[47:32];
    udp_words[14] = held.seq[31:16];
    udp_words[15] = held.seq[15:0];
    udp_words[16] = held.count;
  end

  // Stage 1: groups of up to four words, two adder levels each
  logic [UDP_GROUPS-1:0][17:0] udp_group_s1;
  logic [           1:0][17:0] ip_group_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_group_s1 <= '0;
      ip_group_s1  <= '0;
    end else if (phase == PHASE_BUILD) begin
      for (int unsigned group = 0; group < UDP_GROUPS - 1; group++) begin
        udp_group_s1[group] <= (18'(udp_words[4*group]) + 18'(udp_words[4*group+1]))
                               + (18'(udp_words[4*group+2]) + 18'(udp_words[4*group+3]));
      end
      udp_group_s1[UDP_GROUPS-1] <= 18'(udp_words[UDP_WORDS-1]);
      ip_group_s1[0] <= (18'(IP_CONSTANT_SUM) + 18'(held.local_ip[31:16])) + 18'(held.local_ip[15:0]);
      ip_group_s1[1] <= 18'(held.server_ip[31:16]) + 18'(held.server_ip[15:0]);
    end
  end

  // Stage 2: two partial sums
  logic [ 1:0][20:0] udp_part_s2;
  logic [20:0]       ip_sum_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_part_s2 <= '0;
      ip_sum_s2   <= '0;
    end else if (phase == PHASE_BUILD) begin
      udp_part_s2[0] <= (21'(udp_group_s1[0]) + 21'(udp_group_s1[1])) + 21'(udp_group_s1[2]);
      udp_part_s2[1] <= 21'(udp_group_s1[3]) + 21'(udp_group_s1[4]);
      ip_sum_s2      <= 21'(ip_group_s1[0]) + 21'(ip_group_s1[1]);
    end
  end

  // Stage 3: total and the first fold
  logic [20:0] udp_sum;
  logic [16:0] udp_fold_s3;
  logic [16:0] ip_fold_s3;

  assign udp_sum = udp_part_s2[0] + udp_part_s2[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_fold_s3 <= '0;
      ip_fold_s3  <= '0;
    end else if (phase == PHASE_BUILD) begin
      udp_fold_s3 <= 17'(udp_sum[15:0]) + 17'(udp_sum[20:16]);
      ip_fold_s3  <= 17'(ip_sum_s2[15:0]) + 17'(ip_sum_s2[20:16]);
    end
  end

  // Stage 4: last carry and complement. A UDP checksum that comes out as zero
  // is sent as 0xffff, because zero means no checksum.
  logic [15:0] udp_total;
  logic [15:0] ip_total;
  logic [15:0] udp_checksum;
  logic [15:0] ip_checksum;

  assign udp_total = udp_fold_s3[15:0] + 16'(udp_fold_s3[16]);
  assign ip_total  = ip_fold_s3[15:0] + 16'(ip_fold_s3[16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      udp_checksum <= '0;
      ip_checksum  <= '0;
    end else if (phase == PHASE_BUILD) begin
      udp_checksum <= udp_total == 16'hffff ? 16'hffff : ~udp_total;
      ip_checksum  <= ~ip_total;
    end
  end

  // Frame image, first byte in the top bits
  localparam int unsigned IMAGE_W = 64 * FRAME_WORDS_MAX;
  localparam int unsigned ADDRESSES_W = 96;
  localparam int unsigned VLAN_TAG_W = 32;
  localparam int unsigned AFTER_TAG_W = 8 * FRAME_BYTES_MAX - ADDRESSES_W - VLAN_TAG_W;
  localparam int unsigned TAIL_W = IMAGE_W - 8 * FRAME_BYTES_MAX;

  logic [AFTER_TAG_W-1:0]       image_after_tag;
  logic [    IMAGE_W-1:0]       image;
  // Padded to a power of two, so that no value of the word counter reads
  // past the end
  logic [ 2**INDEX_W-1:0][63:0] image_words;

  always_comb begin
    image_after_tag = {
      ETHERTYPE_IPV4,
      IP_VERSION_TOS,
      IP_TOTAL_LENGTH,
      IP_IDENTIFICATION,
      IP_FLAGS_DF,
      IP_TTL,
      IP_PROTOCOL_UDP,
      ip_checksum,
      held.local_ip,
      held.server_ip,
      held.local_port,
      held.server_port,
      UDP_LENGTH,
      udp_checksum,
      held.session,
      held.seq,
      held.count
    };
    if (held.vlan_enable) begin
      image = {
        held.server_mac,
        held.local_mac,
        ETHERTYPE_VLAN,
        4'h0,
        held.vlan_id,
        image_after_tag,
        {TAIL_W{1'b0}}
      };
    end else begin
      image = {held.server_mac, held.local_mac, image_after_tag, {VLAN_TAG_W + TAIL_W{1'b0}}};
    end

    image_words = '0;
    for (int unsigned word = 0; word < FRAME_WORDS_MAX; word++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        image_words[word][8*lane+:8] = image[IMAGE_W-1-8*(LANES*word+lane)-:8];
      end
    end
  end

  // Send
  logic [INDEX_W-1:0] word_index;
  logic [INDEX_W-1:0] last_index;
  logic [BUILD_W-1:0] build_count;
  gft_feed_frame_word_t word;
  logic word_take;

  always_comb begin
    last_index = held.vlan_enable ? LAST_INDEX_VLAN : LAST_INDEX_PLAIN;
    word.data  = image_words[word_index];
    word.last  = word_index == last_index;
    if (!word.last) begin
      word.keep = '1;
    end else begin
      word.keep = held.vlan_enable ? LAST_KEEP_VLAN : LAST_KEEP_PLAIN;
    end
  end

  always_comb begin
    for (int unsigned line = 0; line < GFT_FEED_LINES; line++) begin
      request_tx_valid[line] = phase == PHASE_SEND && held.line == 1'(line);
      request_tx_word[line]  = word;
    end
  end

  assign word_take = phase == PHASE_SEND && tx_request_ready[held.line];

  always_comb begin
    phase_next = phase;
    case (phase)
      PHASE_IDLE:  if (accept) phase_next = PHASE_BUILD;
      PHASE_BUILD: if (build_count == BUILD_W'(BUILD_STAGES - 1)) phase_next = PHASE_SEND;
      PHASE_SEND:  if (word_take && word.last) phase_next = PHASE_IDLE;
      default:     phase_next = PHASE_IDLE;
    endcase
  end

  // The ready flop stays low through reset, so no request is taken then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase                <= PHASE_IDLE;
      request_decide_ready <= 1'b0;
      build_count          <= '0;
      word_index           <= '0;
    end else begin
      phase                <= phase_next;
      request_decide_ready <= phase_next == PHASE_IDLE;
      if (phase == PHASE_BUILD) begin
        build_count <= build_count + 1'b1;
      end
      if (accept) begin
        word_index <= '0;
      end else if (word_take) begin
        word_index <= word_index + 1'b1;
      end
    end
  end

endmodule
