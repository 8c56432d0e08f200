// Register map of the feed handler: request settings, feed table, status,
// interrupt, feed commands and per-feed readback. Writes come one at a time
// from the AXI4-Lite slave. A read registers its value one cycle after the
// address, and a read of EXPECTED_LO or GAP_END_LO keeps the high half of
// the same sample for the HI register that follows.
module gft_feed_regs_file
  import gft_pkg::*;
  import gft_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_speed_25g,
    input logic init_done,

    // Register access
    input  logic        write_valid,
    input  logic [13:0] write_word,
    input  logic [31:0] write_data,
    input  logic        read_valid,
    input  logic [13:0] read_word,
    output logic [31:0] file_value,

    output logic regs_host_irq,

    // Configuration
    output gft_feed_cfg_t                           regs_all_cfg,
    output gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] regs_all_feed_cfg,

    // Status and interrupt sources, events registered
    input gft_link_t [GFT_FEED_LINES-1:0] pcsrx_regs_link,
    input logic      [GFT_FEED_FEEDS-1:0] mismatch,
    input logic                           irq_gap_lost,
    input logic                           irq_session_end,
    input logic                           irq_host_rx_drop,
    input logic                           irq_store_full,
    input logic                           irq_malformed,
    input logic      [              31:0] us_count,

    // Feed commands and state
    output gft_feed_host_cmd_t regs_decide_cmd,
    input logic decide_regs_cmd_ready,
    input gft_feed_state_t [GFT_FEED_FEEDS-1:0] decide_regs_state,
    input logic [GFT_FEED_COUNT_CELLS_W-1:0] store_regs_free_cells,
    input logic [GFT_FEED_FEEDS-1:0][GFT_FEED_COUNT_CELLS_W-1:0] store_regs_feed_cells
);

  // Byte offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h0004;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_MASK = 16'h000c;
  localparam logic [15:0] REG_TICK_PERIOD = 16'h0010;
  localparam logic [15:0] REG_US_COUNT = 16'h0014;
  localparam logic [15:0] REG_STORE_FREE = 16'h0018;
  localparam logic [15:0] REG_SESSION_MISMATCH = 16'h001c;
  localparam logic [15:0] REG_LOCAL_MAC_LO = 16'h0020;
  localparam logic [15:0] REG_LOCAL_MAC_HI = 16'h0024;
  localparam logic [15:0] REG_LOCAL_IP = 16'h0028;
  localparam logic [15:0] REG_LOCAL_PORT = 16'h002c;
  localparam logic [15:0] REG_SERVER_MAC_LO = 16'h0030;
  localparam logic [15:0] REG_SERVER_MAC_HI = 16'h0034;
  localparam logic [15:0] REG_SERVER_IP = 16'h0038;
  localparam logic [15:0] REG_SERVER_PORT = 16'h003c;
  localparam logic [15:0] REG_VLAN = 16'h0040;
  localparam logic [15:0] REG_REQUEST = 16'h0044;
  localparam logic [15:0] REG_REQUEST_MAX = 16'h0048;
  localparam logic [15:0] REG_GAP_WAIT = 16'h004c;
  localparam logic [15:0] REG_REQUEST_WAIT = 16'h0050;
  localparam logic [15:0] REG_CMD = 16'h0060;
  localparam logic [15:0] REG_CMD_VALUE_LO = 16'h0064;
  localparam logic [15:0] REG_CMD_VALUE_HI = 16'h0068;
  localparam logic [15:0] REG_CMD_STATUS = 16'h006c;
  localparam logic [15:0] REG_FEED = 16'h0100;
  localparam logic [15:0] FEED_STRIDE = 16'h0040;

  // Registers of a feed block, by word
  localparam logic [3:0] FEED_GROUP_A = 4'd0;
  localparam logic [3:0] FEED_PORT_A = 4'd1;
  localparam logic [3:0] FEED_GROUP_B = 4'd2;
  localparam logic [3:0] FEED_PORT_B = 4'd3;
  localparam logic [3:0] FEED_SESSION_0 = 4'd4;
  localparam logic [3:0] FEED_SESSION_1 = 4'd5;
  localparam logic [3:0] FEED_SESSION_2 = 4'd6;
  localparam logic [3:0] FEED_QUOTA = 4'd7;
  localparam logic [3:0] FEED_STATE = 4'd8;
  localparam logic [3:0] FEED_EXPECTED_LO = 4'd9;
  localparam logic [3:0] FEED_EXPECTED_HI = 4'd10;
  localparam logic [3:0] FEED_GAP_END_LO = 4'd11;
  localparam logic [3:0] FEED_GAP_END_HI = 4'd12;
  localparam logic [3:0] FEED_CELLS = 4'd13;

  localparam logic [31:0] BLOCK_ID = 32'h4746_4401;
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_GAP_LOST = 0;
  localparam int unsigned IRQ_SESSION_MISMATCH = 1;
  localparam int unsigned IRQ_SESSION_END = 2;
  localparam int unsigned IRQ_LINK_A = 3;
  localparam int unsigned IRQ_LINK_B = 4;
  localparam int unsigned IRQ_HOST_RX_DROP = 5;
  localparam int unsigned IRQ_STORE_FULL = 6;
  localparam int unsigned IRQ_MALFORMED = 7;
  localparam int unsigned LINK_W = 5;

  logic [15:0] write_address;

  assign write_address = {write_word, 2'b00};

  function automatic logic hit(input logic valid, input logic [15:0] address,
                               input logic [15:0] offset);
    return valid && (address == offset);
  endfunction

  // Request settings
  logic [                31:0] local_mac_lo;
  logic [                15:0] local_mac_hi;
  logic [                31:0] local_ip;
  logic [                15:0] local_port;
  logic [                31:0] server_mac_lo;
  logic [                15:0] server_mac_hi;
  logic [                31:0] server_ip;
  logic [                15:0] server_port;
  logic                        vlan_enable;
  logic [                11:0] vlan_id;
  logic                        request_line;
  logic [GFT_FEED_TRIES_W-1:0] request_tries;
  logic [GFT_FEED_COUNT_W-1:0] request_max;
  logic [GFT_FEED_TIMER_W-1:0] gap_wait;
  logic [GFT_FEED_TIMER_W-1:0] request_wait;
  logic [                15:0] tick_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_mac_lo <= '0;
      local_mac_hi <= '0;
      local_ip <= '0;
      local_port <= '0;
      server_mac_lo <= '0;
      server_mac_hi <= '0;
      server_ip <= '0;
      server_port <= '0;
      vlan_enable <= 1'b0;
      vlan_id <= '0;
      request_line <= GFT_FEED_LINE_A;
      request_tries <= GFT_FEED_TRIES_W'(3);
      request_max <= GFT_FEED_COUNT_W'(1000);
      gap_wait <= GFT_FEED_TIMER_W'(20);
      request_wait <= GFT_FEED_TIMER_W'(100);
      tick_period <= 16'd3125;
    end else begin
      if (hit(write_valid, write_address, REG_LOCAL_MAC_LO)) local_mac_lo <= write_data;
      if (hit(write_valid, write_address, REG_LOCAL_MAC_HI)) local_mac_hi <= write_data[15:0];
      if (hit(write_valid, write_address, REG_LOCAL_IP)) local_ip <= write_data;
      if (hit(write_valid, write_address, REG_LOCAL_PORT)) local_port <= write_data[15:0];
      if (hit(write_valid, write_address, REG_SERVER_MAC_LO)) server_mac_lo <= write_data;
      if (hit(write_valid, write_address, REG_SERVER_MAC_HI)) server_mac_hi <= write_data[15:0];
      if (hit(write_valid, write_address, REG_SERVER_IP)) server_ip <= write_data;
      if (hit(write_valid, write_address, REG_SERVER_PORT)) server_port <= write_data[15:0];
      if (hit(write_valid, write_address, REG_VLAN)) begin
        vlan_enable <= write_data[16];
        vlan_id <= write_data[11:0];
      end
      if (hit(write_valid, write_address, REG_REQUEST)) begin
        request_line  <= write_data[0];
        request_tries <= write_data[8+:GFT_FEED_TRIES_W];
      end
      if (hit(write_valid, write_address, REG_REQUEST_MAX))
        request_max <= write_data[GFT_FEED_COUNT_W-1:0];
      if (hit(write_valid, write_address, REG_GAP_WAIT))
        gap_wait <= write_data[GFT_FEED_TIMER_W-1:0];
      if (hit(write_valid, write_address, REG_REQUEST_WAIT))
        request_wait <= write_data[GFT_FEED_TIMER_W-1:0];
      if (hit(write_valid, write_address, REG_TICK_PERIOD)) tick_period <= write_data[15:0];
    end
  end

  assign regs_all_cfg = '{
          local_mac: {local_mac_hi, local_mac_lo},
          local_ip: local_ip,
          local_port: local_port,
          server_mac: {server_mac_hi, server_mac_lo},
          server_ip: server_ip,
          server_port: server_port,
          vlan_enable: vlan_enable,
          vlan_id: vlan_id,
          request_line: request_line,
          request_max: request_max,
          request_tries: request_tries,
          gap_wait: gap_wait,
          request_wait: request_wait,
          tick_period: tick_period
      };

  // Feed table
  logic [GFT_FEED_FEEDS-1:0][GFT_FEED_LINES-1:0][31:0] feed_group;
  logic [GFT_FEED_FEEDS-1:0][GFT_FEED_LINES-1:0][15:0] feed_port;
  logic [GFT_FEED_FEEDS-1:0][GFT_FEED_SESSION_W-1:0] feed_session;
  logic [GFT_FEED_FEEDS-1:0][GFT_FEED_CELL_W-1:0] feed_quota;

  for (genvar f = 0; f < GFT_FEED_FEEDS; f++) begin : g_feed
    localparam logic [15:0] BASE = REG_FEED + FEED_STRIDE * 16'(f);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feed_group[f] <= '0;
        feed_port[f] <= '0;
        feed_session[f] <= '0;
        feed_quota[f] <= GFT_FEED_CELL_W'(128);
      end else begin
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_GROUP_A, 2'b00}))
          feed_group[f][0] <= write_data;
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_PORT_A, 2'b00}))
          feed_port[f][0] <= write_data[15:0];
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_GROUP_B, 2'b00}))
          feed_group[f][1] <= write_data;
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_PORT_B, 2'b00}))
          feed_port[f][1] <= write_data[15:0];
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_SESSION_0, 2'b00}))
          feed_session[f][79:48] <= write_data;
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_SESSION_1, 2'b00}))
          feed_session[f][47:16] <= write_data;
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_SESSION_2, 2'b00}))
          feed_session[f][15:0] <= write_data[15:0];
        if (hit(write_valid, write_address, BASE + {10'd0, FEED_QUOTA, 2'b00}))
          feed_quota[f] <= write_data[GFT_FEED_CELL_W-1:0];
      end
    end

    assign regs_all_feed_cfg[f] = '{
            group: feed_group[f],
            port: feed_port[f],
            session: feed_session[f],
            quota: feed_quota[f]
        };
  end

  // Speed strap, sampled on the first edge after reset
  logic speed_sampled;
  logic speed_25g;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      speed_sampled <= 1'b0;
      speed_25g <= 1'b0;
    end else if (!speed_sampled) begin
      speed_sampled <= 1'b1;
      speed_25g <= cfg_speed_25g;
    end
  end

  // Line status
  logic [GFT_FEED_LINES-1:0][LINK_W-1:0] link_status;
  logic [GFT_FEED_LINES-1:0][LINK_W-1:0] link_status_q;
  logic                                  link_primed;
  logic [GFT_FEED_LINES-1:0]             link_change;

  for (genvar line = 0; line < GFT_FEED_LINES; line++) begin : g_link
    assign link_status[line] = {
      pcsrx_regs_link[line].rx_local_fault,
      pcsrx_regs_link[line].remote_fault,
      pcsrx_regs_link[line].local_fault,
      pcsrx_regs_link[line].hi_ber,
      pcsrx_regs_link[line].block_lock
    };
    assign link_change[line] = link_primed && (link_status[line] != link_status_q[line]);
  end

  // The state seen in the first cycle after reset is the starting point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_primed   <= 1'b0;
      link_status_q <= '0;
    end else begin
      link_primed   <= 1'b1;
      link_status_q <= link_status;
    end
  end

  // Interrupt and sticky mismatch bits. A cause that fires in the cycle it is
  // cleared stays set.
  logic [         IRQ_W-1:0] irq_set;
  logic [         IRQ_W-1:0] irq_status;
  logic [         IRQ_W-1:0] irq_mask;
  logic [GFT_FEED_FEEDS-1:0] session_mismatch;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_GAP_LOST] = irq_gap_lost;
    irq_set[IRQ_SESSION_MISMATCH] = mismatch != '0;
    irq_set[IRQ_SESSION_END] = irq_session_end;
    irq_set[IRQ_LINK_A] = link_change[GFT_FEED_LINE_A];
    irq_set[IRQ_LINK_B] = link_change[GFT_FEED_LINE_B];
    irq_set[IRQ_HOST_RX_DROP] = irq_host_rx_drop;
    irq_set[IRQ_STORE_FULL] = irq_store_full;
    irq_set[IRQ_MALFORMED] = irq_malformed;
  end

  logic [         IRQ_W-1:0] irq_clear;
  logic [GFT_FEED_FEEDS-1:0] mismatch_clear;

  assign irq_clear = hit(write_valid, write_address, REG_IRQ_STATUS) ? write_data[IRQ_W-1:0] : '0;
  assign mismatch_clear = hit(
      write_valid, write_address, REG_SESSION_MISMATCH
  ) ? write_data[GFT_FEED_FEEDS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_mask <= '0;
      session_mismatch <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      session_mismatch <= (session_mismatch & ~mismatch_clear) | mismatch;
      if (hit(write_valid, write_address, REG_IRQ_MASK)) irq_mask <= write_data[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_host_irq <= 1'b0;
    end else begin
      regs_host_irq <= (irq_status & irq_mask) != '0;
    end
  end

  // Feed commands, held until the decision unit takes one
  logic [31:0] cmd_value_lo;
  logic [31:0] cmd_value_hi;
  logic        cmd_write;
  logic [ 2:0] cmd_code;
  logic        cmd_known;

  // Codes outside the four commands are dropped without setting BUSY
  assign cmd_code = write_data[2:0];
  assign cmd_known = (cmd_code >= 3'(GFT_FEED_CMD_ENABLE)) && (cmd_code <= 3'(GFT_FEED_CMD_LEARN));
  assign cmd_write = hit(
      write_valid, write_address, REG_CMD
  ) && cmd_known && !regs_decide_cmd.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_value_lo <= '0;
      cmd_value_hi <= '0;
    end else begin
      if (hit(write_valid, write_address, REG_CMD_VALUE_LO)) cmd_value_lo <= write_data;
      if (hit(write_valid, write_address, REG_CMD_VALUE_HI)) cmd_value_hi <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_decide_cmd <= '0;
    end else if (cmd_write) begin
      regs_decide_cmd <= '{
          valid: 1'b1,
          cmd: gft_feed_cmd_e'(cmd_code),
          feed: write_data[8+:GFT_FEED_W],
          value: {cmd_value_hi, cmd_value_lo}
      };
    end else if (regs_decide_cmd.valid && decide_regs_cmd_ready) begin
      regs_decide_cmd.valid <= 1'b0;
    end
  end

  // Per-feed readback. Feed blocks start at word 0x40, so the feed number is
  // the word's bits 7:4 less 4.
  logic                                       feed_page;
  logic            [    GFT_FEED_W-1:0]       read_feed;
  logic            [               3:0]       read_field;
  /* verilator lint_off UNUSEDSIGNAL */
  // The mismatch pulse reaches the sticky bits through the parent
  gft_feed_state_t                            state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [GFT_FEED_FEEDS-1:0][31:0] expected_hi;
  logic            [GFT_FEED_FEEDS-1:0][31:0] gap_end_hi;

  assign feed_page = (read_word[13:8] == '0) && (read_word[7:6] != 2'b00)
      && (read_word[7:6] != 2'b11);
  assign read_feed = GFT_FEED_W'(read_word[7:4] - 4'd4);
  assign read_field = read_word[3:0];
  assign state = decide_regs_state[read_feed];

  for (genvar f = 0; f < GFT_FEED_FEEDS; f++) begin : g_latch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_hi[f] <= '0;
        gap_end_hi[f]  <= '0;
      end else if (read_valid && feed_page && (read_feed == GFT_FEED_W'(f))) begin
        if (read_field == FEED_EXPECTED_LO) begin
          expected_hi[f] <= decide_regs_state[f].expected[63:32];
        end
        if (read_field == FEED_GAP_END_LO) begin
          gap_end_hi[f] <= decide_regs_state[f].gap_end[63:32];
        end
      end
    end
  end

  logic [31:0] feed_value;

  always_comb begin
    feed_value = '0;
    case (read_field)
      FEED_GROUP_A: feed_value = feed_group[read_feed][0];
      FEED_PORT_A: feed_value[15:0] = feed_port[read_feed][0];
      FEED_GROUP_B: feed_value = feed_group[read_feed][1];
      FEED_PORT_B: feed_value[15:0] = feed_port[read_feed][1];
      FEED_SESSION_0: feed_value = feed_session[read_feed][79:48];
      FEED_SESSION_1: feed_value = feed_session[read_feed][47:16];
      FEED_SESSION_2: feed_value[15:0] = feed_session[read_feed][15:0];
      FEED_QUOTA: feed_value[GFT_FEED_CELL_W-1:0] = feed_quota[read_feed];
      FEED_STATE: begin
        feed_value[0] = state.enabled;
        feed_value[1] = state.ended;
        feed_value[2] = state.learning;
        feed_value[3] = state.command_pending;
        feed_value[4] = state.in_flight;
        feed_value[5] = state.front;
        feed_value[6] = state.held;
        feed_value[7] = state.standby;
        feed_value[9:8] = state.gap;
        feed_value[12+:GFT_FEED_TRIES_W] = state.tries;
      end
      FEED_EXPECTED_LO: feed_value = state.expected[31:0];
      FEED_EXPECTED_HI: feed_value = expected_hi[read_feed];
      FEED_GAP_END_LO: feed_value = state.gap_end[31:0];
      FEED_GAP_END_HI: feed_value = gap_end_hi[read_feed];
      FEED_CELLS: feed_value[GFT_FEED_COUNT_CELLS_W-1:0] = store_regs_feed_cells[read_feed];
      default: feed_value = '0;
    endcase
  end

  // Read multiplexer
  logic [31:0] value;

  always_comb begin
    value = '0;
    case ({
      read_word, 2'b00
    })
      REG_ID: value = BLOCK_ID;
      REG_STATUS: begin
        value[0] = init_done;
        value[1] = speed_25g;
        for (int line = 0; line < GFT_FEED_LINES; line++) begin
          value[8+8*line+:LINK_W] = link_status[line];
        end
      end
      REG_IRQ_STATUS: value[IRQ_W-1:0] = irq_status;
      REG_IRQ_MASK: value[IRQ_W-1:0] = irq_mask;
      REG_TICK_PERIOD: value[15:0] = tick_period;
      REG_US_COUNT: value = us_count;
      REG_STORE_FREE: value[GFT_FEED_COUNT_CELLS_W-1:0] = init_done ? store_regs_free_cells : '0;
      REG_SESSION_MISMATCH: value[GFT_FEED_FEEDS-1:0] = session_mismatch;
      REG_LOCAL_MAC_LO: value = local_mac_lo;
      REG_LOCAL_MAC_HI: value[15:0] = local_mac_hi;
      REG_LOCAL_IP: value = local_ip;
      REG_LOCAL_PORT: value[15:0] = local_port;
      REG_SERVER_MAC_LO: value = server_mac_lo;
      REG_SERVER_MAC_HI: value[15:0] = server_mac_hi;
      REG_SERVER_IP: value = server_ip;
      REG_SERVER_PORT: value[15:0] = server_port;
      REG_VLAN: begin
        value[11:0] = vlan_id;
        value[16]   = vlan_enable;
      end
      REG_REQUEST: begin
        value[0] = request_line;
        value[8+:GFT_FEED_TRIES_W] = request_tries;
      end
      REG_REQUEST_MAX: value[GFT_FEED_COUNT_W-1:0] = request_max;
      REG_GAP_WAIT: value[GFT_FEED_TIMER_W-1:0] = gap_wait;
      REG_REQUEST_WAIT: value[GFT_FEED_TIMER_W-1:0] = request_wait;
      REG_CMD_VALUE_LO: value = cmd_value_lo;
      REG_CMD_VALUE_HI: value = cmd_value_hi;
      REG_CMD_STATUS: value[0] = regs_decide_cmd.valid;
      default: value = feed_page ? feed_value : '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      file_value <= '0;
    end else begin
      file_value <= value;
    end
  end

endmodule
