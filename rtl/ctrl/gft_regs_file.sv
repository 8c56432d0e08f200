// Register map: configuration, staging record, session and template commands,
// interrupt, snapshot and the read multiplexer. Writes arrive one at a time from
// the AXI4-Lite slave, and a read returns the values held in the cycle after
// its address is taken.
module gft_regs_file
  import gft_pkg::*;
  import gft_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_speed_25g,
    input logic init_done,

    // Register access
    input  logic        write_valid,
    input  logic [13:0] write_word,
    input  logic [31:0] write_data,
    input  logic [13:0] read_word,
    output logic [31:0] read_data,

    output logic regs_host_irq,

    // Configuration and time base
    output gft_global_cfg_t                          regs_all_gcfg,
    output logic            [                  15:0] tick_period,
    input  logic            [                  31:0] us_count,
    output logic            [$clog2(GFT_EVENTS)-1:0] count_index,
    input  logic            [                  31:0] count_value,

    // Status sources
    input gft_link_t pcsrx_regs_link,
    input logic      host_rx_rollback,

    // Session table
    output regs_sess_t regs_sess_req,
    input  sess_regs_t sess_regs_status,

    // Slow path
    output regs_slow_t regs_slow_cfg,
    input  slow_regs_t slow_regs_status,

    // Templates
    output gft_template_req_t    regs_frame_template,
    input  gft_template_status_t frame_regs_template,

    // Session state and snapshot sources
    input gft_session_state_e                   sess_regs_state     [GFT_SESSIONS],
    input logic               [            3:0] sess_regs_generation[GFT_SESSIONS],
    input logic               [           31:0] tcptx_regs_snd_nxt  [GFT_SESSIONS],
    input logic               [           31:0] tcprx_regs_snd_una  [GFT_SESSIONS],
    input logic               [           31:0] tcprx_regs_snd_wnd  [GFT_SESSIONS],
    input logic               [           31:0] tcprx_regs_rcv_nxt  [GFT_SESSIONS],
    input logic               [           31:0] tcprx_regs_ts_recent[GFT_SESSIONS],
    input logic               [GFT_QUOTA_W-1:0] pool_regs_cells     [GFT_SESSIONS],
    input logic               [   GFT_CELL_W:0] pool_regs_free_count
);

  localparam int unsigned WORD_W = 14;
  localparam int unsigned COUNT_INDEX_W = $clog2(GFT_EVENTS);

  function automatic logic write_hit(input logic valid, input logic [13:0] word,
                                     input logic [15:0] offset);
    return valid && ({word, 2'b00} == offset);
  endfunction

  // Global configuration
  logic [         31:0] local_mac_lo;
  logic [         15:0] local_mac_hi;
  logic [         31:0] local_ip;
  logic [          7:0] ip_ttl;
  logic [         15:0] rx_window;
  logic [         15:0] ack_delay_us;
  logic [         15:0] ack_bound;
  logic [         15:0] retrans_bound;
  logic [         15:0] host_bound;
  logic [          3:0] expiry_limit;
  logic [          3:0] probe_limit;
  logic [GFT_RTO_W-1:0] rto_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_mac_lo <= '0;
      local_mac_hi <= '0;
      local_ip <= '0;
      ip_ttl <= 8'd64;
      tick_period <= 16'd3125;
      rx_window <= 16'd8192;
      ack_delay_us <= 16'd40;
      ack_bound <= 16'd1024;
      retrans_bound <= 16'd4096;
      host_bound <= 16'd8192;
      expiry_limit <= 4'd8;
      probe_limit <= 4'd15;
      rto_max <= GFT_RTO_W'(2_000_000);
    end else begin
      if (write_hit(write_valid, write_word, GFT_REG_LOCAL_MAC_LO)) local_mac_lo <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_LOCAL_MAC_HI))
        local_mac_hi <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_LOCAL_IP)) local_ip <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_IP_TTL)) ip_ttl <= write_data[7:0];
      if (write_hit(write_valid, write_word, GFT_REG_TICK_PERIOD)) tick_period <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_RX_WINDOW)) rx_window <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_ACK_DELAY_US))
        ack_delay_us <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_ACK_BOUND)) ack_bound <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_RETRANS_BOUND))
        retrans_bound <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_HOST_BOUND)) host_bound <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_LIMITS)) begin
        expiry_limit <= write_data[3:0];
        probe_limit  <= write_data[11:8];
      end
      if (write_hit(write_valid, write_word, GFT_REG_RTO_MAX)) rto_max <= write_data[GFT_RTO_W-1:0];
    end
  end

  assign regs_all_gcfg = '{
          local_mac: {local_mac_hi, local_mac_lo},
          local_ip: local_ip,
          ip_ttl: ip_ttl,
          rx_window: rx_window,
          ack_delay_us: ack_delay_us,
          ack_bound: ack_bound,
          retrans_bound: retrans_bound,
          host_bound: host_bound,
          expiry_limit: expiry_limit,
          probe_limit: probe_limit,
          rto_max: rto_max
      };

  assign regs_slow_cfg = '{enable: init_done};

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

  // Interrupt causes
  logic [GFT_SESSIONS-1:0] frozen;
  logic [GFT_SESSIONS-1:0] frozen_seen;
  logic [GFT_SESSIONS-1:0] freeze_event;
  logic [             2:0] link_fault;
  logic [             2:0] link_fault_q;
  logic                    link_primed;
  logic                    link_change;
  logic [   GFT_IRQ_W-1:0] irq_status;
  logic [   GFT_IRQ_W-1:0] irq_mask;
  logic [   GFT_IRQ_W-1:0] irq_set;

  for (genvar s = 0; s < GFT_SESSIONS; s++) begin : g_frozen
    assign freeze_event[s] = (sess_regs_state[s] == GFT_SESSION_FROZEN) && !frozen_seen[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frozen_seen[s] <= 1'b0;
      end else begin
        frozen_seen[s] <= (sess_regs_state[s] == GFT_SESSION_FROZEN);
      end
    end
  end

  // The fault state seen on the first cycle after reset is the starting
  // point, not a change.
  assign link_fault = {
    pcsrx_regs_link.rx_local_fault, pcsrx_regs_link.remote_fault, pcsrx_regs_link.local_fault
  };
  assign link_change = link_primed && (link_fault != link_fault_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_primed  <= 1'b0;
      link_fault_q <= '0;
    end else begin
      link_primed  <= 1'b1;
      link_fault_q <= link_fault;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[GFT_IRQ_FROZEN] = freeze_event != '0;
    irq_set[GFT_IRQ_LINK] = link_change;
    irq_set[GFT_IRQ_HOST_DROP] = host_rx_rollback;
  end

  // A cause that fires in the cycle it is cleared stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_mask <= '0;
      frozen <= '0;
    end else begin
      irq_status <= (irq_status & ~(write_hit(
          write_valid, write_word, GFT_REG_IRQ_STATUS
      ) ? write_data[GFT_IRQ_W-1:0] : '0)) | irq_set;
      frozen <= (frozen & ~(write_hit(
          write_valid, write_word, GFT_REG_FROZEN
      ) ? write_data : '0)) | freeze_event;
      if (write_hit(write_valid, write_word, GFT_REG_IRQ_MASK))
        irq_mask <= write_data[GFT_IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_host_irq <= 1'b0;
    end else begin
      regs_host_irq <= (irq_status & irq_mask) != '0;
    end
  end

  // Staging record
  logic [           31:0] stg_peer_mac_lo;
  logic [           15:0] stg_peer_mac_hi;
  logic [           31:0] stg_peer_ip;
  logic [           31:0] stg_ports;
  logic [           16:0] stg_vlan;
  logic                   stg_ts_en;
  logic [            3:0] stg_snd_scale;
  logic [            3:0] stg_rcv_scale;
  logic [  GFT_MSS_W-1:0] stg_mss;
  logic [           31:0] stg_snd_nxt;
  logic [           31:0] stg_rcv_nxt;
  logic [           31:0] stg_snd_wnd;
  logic [           31:0] stg_ts_recent;
  logic [  GFT_RTO_W-1:0] stg_rto;
  logic [GFT_QUOTA_W-1:0] stg_quota;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_peer_mac_lo <= '0;
      stg_peer_mac_hi <= '0;
      stg_peer_ip <= '0;
      stg_ports <= '0;
      stg_vlan <= '0;
      stg_ts_en <= 1'b0;
      stg_snd_scale <= '0;
      stg_rcv_scale <= '0;
      stg_mss <= '0;
      stg_snd_nxt <= '0;
      stg_rcv_nxt <= '0;
      stg_snd_wnd <= '0;
      stg_ts_recent <= '0;
      stg_rto <= '0;
      stg_quota <= '0;
    end else begin
      if (write_hit(write_valid, write_word, GFT_REG_STG_PEER_MAC_LO))
        stg_peer_mac_lo <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_PEER_MAC_HI))
        stg_peer_mac_hi <= write_data[15:0];
      if (write_hit(write_valid, write_word, GFT_REG_STG_PEER_IP)) stg_peer_ip <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_PORTS)) stg_ports <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_VLAN)) stg_vlan <= write_data[16:0];
      if (write_hit(write_valid, write_word, GFT_REG_STG_OPTIONS)) begin
        stg_ts_en <= write_data[0];
        stg_snd_scale <= write_data[7:4];
        stg_rcv_scale <= write_data[11:8];
        stg_mss <= write_data[16+:GFT_MSS_W];
      end
      if (write_hit(write_valid, write_word, GFT_REG_STG_SND_NXT)) stg_snd_nxt <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_RCV_NXT)) stg_rcv_nxt <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_SND_WND)) stg_snd_wnd <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_TS_RECENT)) stg_ts_recent <= write_data;
      if (write_hit(write_valid, write_word, GFT_REG_STG_RTO)) stg_rto <= write_data[GFT_RTO_W-1:0];
      if (write_hit(write_valid, write_word, GFT_REG_STG_QUOTA))
        stg_quota <= write_data[GFT_QUOTA_W-1:0];
    end
  end

  // Session commands; a snapshot is taken here and never reaches the table
  logic                                 sess_busy;
  logic                                 sess_refused;
  logic                                 cmd_valid;
  gft_session_cmd_e                     cmd;
  logic             [GFT_SESSION_W-1:0] cmd_session;
  logic                                 cmd_write;
  logic             [              2:0] cmd_code;
  logic             [GFT_SESSION_W-1:0] cmd_code_session;
  logic                                 cmd_to_table;
  logic                                 cmd_snapshot;

  assign cmd_write = write_hit(write_valid, write_word, GFT_REG_SESSION_CMD) && !sess_busy;
  assign cmd_code = write_data[2:0];
  assign cmd_code_session = write_data[8+:GFT_SESSION_W];
  assign cmd_to_table = cmd_write && (cmd_code >= 3'(GFT_CMD_ACTIVATE))
      && (cmd_code <= 3'(GFT_CMD_REMOVE));
  assign cmd_snapshot = cmd_write && (cmd_code == 3'(GFT_CMD_SNAPSHOT));

  // The table acts on a command in the cycle of the write, as a snapshot does,
  // so an activation lands in the cycle after the AXI handshake.
  assign cmd_valid = cmd_to_table;
  assign cmd = gft_session_cmd_e'(cmd_code);
  assign cmd_session = cmd_code_session;

  // Codes other than the five commands are refused at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sess_busy <= 1'b0;
      sess_refused <= 1'b0;
    end else if (cmd_write) begin
      sess_busy <= cmd_to_table;
      sess_refused <= !cmd_to_table && !cmd_snapshot;
    end else if (sess_regs_status.cmd_done) begin
      sess_busy <= 1'b0;
      sess_refused <= sess_regs_status.cmd_refused;
    end
  end

  assign regs_sess_req = '{
          cmd_valid: cmd_valid,
          cmd: cmd,
          session: cmd_session,
          staging_cfg: '{
              peer_mac: {stg_peer_mac_hi, stg_peer_mac_lo},
              peer_ip: stg_peer_ip,
              local_port: stg_ports[31:16],
              peer_port: stg_ports[15:0],
              vlan_en: stg_vlan[16],
              vlan_tci: stg_vlan[15:0],
              ts_en: stg_ts_en,
              mss: stg_mss,
              snd_scale: stg_snd_scale,
              rcv_scale: stg_rcv_scale,
              rto_base: stg_rto,
              quota: stg_quota
          },
          staging_init: '{
              snd_iss: stg_snd_nxt,
              rcv_irs: stg_rcv_nxt,
              snd_wnd: stg_snd_wnd,
              ts_recent: stg_ts_recent
          }
      };

  // Snapshot of one session's sequence state
  logic [GFT_SESSION_W-1:0] snap_session;
  logic [             31:0] snap_snd_una;
  logic [             31:0] snap_snd_nxt;
  logic [             31:0] snap_snd_wnd;
  logic [             31:0] snap_rcv_nxt;
  logic [             31:0] snap_ts_recent;
  logic [  GFT_QUOTA_W-1:0] snap_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_session <= '0;
      snap_snd_una <= '0;
      snap_snd_nxt <= '0;
      snap_snd_wnd <= '0;
      snap_rcv_nxt <= '0;
      snap_ts_recent <= '0;
      snap_cells <= '0;
    end else if (cmd_snapshot) begin
      snap_session <= cmd_code_session;
      snap_snd_una <= tcprx_regs_snd_una[cmd_code_session];
      snap_snd_nxt <= tcptx_regs_snd_nxt[cmd_code_session];
      snap_snd_wnd <= tcprx_regs_snd_wnd[cmd_code_session];
      snap_rcv_nxt <= tcprx_regs_rcv_nxt[cmd_code_session];
      snap_ts_recent <= tcprx_regs_ts_recent[cmd_code_session];
      snap_cells <= pool_regs_cells[cmd_code_session];
    end
  end

  // Template line buffer and descriptor
  logic [31:0] tmpl_line[GFT_TMPL_LINE_WORDS];
  logic [GFT_MSG_LEN_W-1:0] tmpl_length;
  logic [GFT_LATE_FIELDS-1:0] tmpl_late_en;
  logic [8:0] tmpl_late_offset[GFT_LATE_FIELDS];
  logic [3:0] tmpl_late_size[GFT_LATE_FIELDS];
  logic [8:0] tmpl_comp;
  logic [15:0] tmpl_declared;

  for (genvar k = 0; k < GFT_TMPL_LINE_WORDS; k++) begin : g_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tmpl_line[k] <= '0;
      end else if (write_hit(write_valid, write_word, GFT_REG_TMPL_LINE + 16'(4 * k))) begin
        tmpl_line[k] <= write_data;
      end
    end
  end

  for (genvar i = 0; i < GFT_LATE_FIELDS; i++) begin : g_late
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tmpl_late_offset[i] <= '0;
        tmpl_late_size[i]   <= '0;
      end else if (write_hit(write_valid, write_word, GFT_REG_TMPL_LATE + 16'(4 * i))) begin
        tmpl_late_offset[i] <= write_data[8:0];
        tmpl_late_size[i]   <= write_data[19:16];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_length <= '0;
      tmpl_late_en <= '0;
      tmpl_comp <= '0;
      tmpl_declared <= '0;
    end else begin
      if (write_hit(write_valid, write_word, GFT_REG_TMPL_LENGTH))
        tmpl_length <= write_data[GFT_MSG_LEN_W-1:0];
      if (write_hit(write_valid, write_word, GFT_REG_TMPL_LATE_EN))
        tmpl_late_en <= write_data[GFT_LATE_FIELDS-1:0];
      if (write_hit(write_valid, write_word, GFT_REG_TMPL_COMP)) tmpl_comp <= write_data[8:0];
      if (write_hit(write_valid, write_word, GFT_REG_TMPL_DECLARED))
        tmpl_declared <= write_data[15:0];
    end
  end

  gft_template_desc_t tmpl_desc;
  logic [GFT_WORD_W-1:0] tmpl_line_packed;

  always_comb begin
    tmpl_desc.length  = tmpl_length;
    tmpl_desc.late_en = tmpl_late_en;
    for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
      tmpl_desc.late_offset[i] = tmpl_late_offset[i];
      tmpl_desc.late_size[i]   = tmpl_late_size[i];
    end
    tmpl_desc.comp_offset  = tmpl_comp;
    tmpl_desc.declared_sum = tmpl_declared;
    for (int k = 0; k < GFT_TMPL_LINE_WORDS; k++) begin
      tmpl_line_packed[32*k+:32] = tmpl_line[k];
    end
  end

  // Template command, held until the frame builder takes it. The line and
  // descriptor are copied with the command so that software may refill the
  // buffer while it waits.
  gft_template_req_t tmpl_req;
  logic tmpl_cmd_write;
  logic tmpl_done;
  logic tmpl_refused;
  logic [15:0] tmpl_sum;
  logic [GFT_TEMPLATES-1:0] tmpl_valid;

  assign tmpl_cmd_write = write_hit(write_valid, write_word, GFT_REG_TMPL_CMD) && !tmpl_req.valid;
  assign tmpl_done = tmpl_req.valid && frame_regs_template.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_req <= '0;
    end else if (tmpl_cmd_write) begin
      tmpl_req <= '{
          valid: 1'b1,
          op: gft_template_op_e'(write_data[1:0]),
          template_id: write_data[4+:GFT_TEMPLATE_W],
          word: write_data[11:8],
          line: tmpl_line_packed,
          desc: tmpl_desc
      };
    end else if (tmpl_done) begin
      tmpl_req.valid <= 1'b0;
    end
  end

  assign regs_frame_template = tmpl_req;

  // Valid bits follow completed commits, invalidates and line writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmpl_refused <= 1'b0;
      tmpl_sum <= '0;
      tmpl_valid <= '0;
    end else if (tmpl_done) begin
      if (tmpl_req.op == GFT_TMPL_COMMIT) begin
        tmpl_refused <= frame_regs_template.error;
        tmpl_valid[tmpl_req.template_id] <= !frame_regs_template.error;
        if (!frame_regs_template.error) begin
          tmpl_sum <= frame_regs_template.sum;
        end
      end else if (tmpl_req.op != GFT_TMPL_WRITE_DESC) begin
        tmpl_valid[tmpl_req.template_id] <= 1'b0;
      end
    end
  end

  // Read multiplexer
  logic [GFT_SESSION_W-1:0] read_session;
  logic [GFT_LATE_W-1:0] read_late;

  assign read_session = read_word[GFT_SESSION_W-1:0];
  assign read_late = GFT_LATE_W'(read_word - GFT_REG_TMPL_LATE[15:2]);
  // Counters 0 to 31 sit at 0x0080 and counters 32 and up at 0x0060
  assign count_index = read_word[5] ? COUNT_INDEX_W'(read_word[4:0])
                                    : COUNT_INDEX_W'(32 + read_word[2:0]);

  always_comb begin
    read_data = '0;
    case (read_word)
      GFT_REG_ID[15:2]: read_data = GFT_BLOCK_ID;
      GFT_REG_STATUS[15:2]:
      read_data[6:0] = {
        pcsrx_regs_link.rx_local_fault,
        speed_25g,
        pcsrx_regs_link.remote_fault,
        pcsrx_regs_link.local_fault,
        pcsrx_regs_link.hi_ber,
        pcsrx_regs_link.block_lock,
        init_done
      };
      GFT_REG_LOCAL_MAC_LO[15:2]: read_data = local_mac_lo;
      GFT_REG_LOCAL_MAC_HI[15:2]: read_data[15:0] = local_mac_hi;
      GFT_REG_LOCAL_IP[15:2]: read_data = local_ip;
      GFT_REG_IP_TTL[15:2]: read_data[7:0] = ip_ttl;
      GFT_REG_TICK_PERIOD[15:2]: read_data[15:0] = tick_period;
      GFT_REG_RX_WINDOW[15:2]: read_data[15:0] = rx_window;
      GFT_REG_ACK_DELAY_US[15:2]: read_data[15:0] = ack_delay_us;
      GFT_REG_ACK_BOUND[15:2]: read_data[15:0] = ack_bound;
      GFT_REG_RETRANS_BOUND[15:2]: read_data[15:0] = retrans_bound;
      GFT_REG_HOST_BOUND[15:2]: read_data[15:0] = host_bound;
      GFT_REG_LIMITS[15:2]: begin
        read_data[3:0]  = expiry_limit;
        read_data[11:8] = probe_limit;
      end
      GFT_REG_RTO_MAX[15:2]: read_data[GFT_RTO_W-1:0] = rto_max;
      GFT_REG_IRQ_STATUS[15:2]: read_data[GFT_IRQ_W-1:0] = irq_status;
      GFT_REG_IRQ_MASK[15:2]: read_data[GFT_IRQ_W-1:0] = irq_mask;
      GFT_REG_FROZEN[15:2]: read_data = frozen;
      GFT_REG_US_COUNT[15:2]: read_data = us_count;
      GFT_REG_POOL_FREE[15:2]: read_data[GFT_CELL_W:0] = init_done ? pool_regs_free_count : '0;
      GFT_REG_HOST_LEVEL[15:2]: begin
        read_data[12:0]  = slow_regs_status.rx_level;
        read_data[27:16] = slow_regs_status.tx_level;
      end
      GFT_REG_STG_PEER_MAC_LO[15:2]: read_data = stg_peer_mac_lo;
      GFT_REG_STG_PEER_MAC_HI[15:2]: read_data[15:0] = stg_peer_mac_hi;
      GFT_REG_STG_PEER_IP[15:2]: read_data = stg_peer_ip;
      GFT_REG_STG_PORTS[15:2]: read_data = stg_ports;
      GFT_REG_STG_VLAN[15:2]: read_data[16:0] = stg_vlan;
      GFT_REG_STG_OPTIONS[15:2]: begin
        read_data[0] = stg_ts_en;
        read_data[7:4] = stg_snd_scale;
        read_data[11:8] = stg_rcv_scale;
        read_data[16+:GFT_MSS_W] = stg_mss;
      end
      GFT_REG_STG_SND_NXT[15:2]: read_data = stg_snd_nxt;
      GFT_REG_STG_RCV_NXT[15:2]: read_data = stg_rcv_nxt;
      GFT_REG_STG_SND_WND[15:2]: read_data = stg_snd_wnd;
      GFT_REG_STG_TS_RECENT[15:2]: read_data = stg_ts_recent;
      GFT_REG_STG_RTO[15:2]: read_data[GFT_RTO_W-1:0] = stg_rto;
      GFT_REG_STG_QUOTA[15:2]: read_data[GFT_QUOTA_W-1:0] = stg_quota;
      GFT_REG_SESSION_CMD_STATUS[15:2]: read_data[1:0] = {sess_refused, sess_busy};
      GFT_REG_SNAP_SESSION[15:2]: read_data[GFT_SESSION_W-1:0] = snap_session;
      GFT_REG_SNAP_SND_UNA[15:2]: read_data = snap_snd_una;
      GFT_REG_SNAP_SND_NXT[15:2]: read_data = snap_snd_nxt;
      GFT_REG_SNAP_SND_WND[15:2]: read_data = snap_snd_wnd;
      GFT_REG_SNAP_RCV_NXT[15:2]: read_data = snap_rcv_nxt;
      GFT_REG_SNAP_TS_RECENT[15:2]: read_data = snap_ts_recent;
      GFT_REG_SNAP_CELLS[15:2]: read_data[GFT_QUOTA_W-1:0] = snap_cells;
      GFT_REG_TMPL_LENGTH[15:2]: read_data[GFT_MSG_LEN_W-1:0] = tmpl_length;
      GFT_REG_TMPL_LATE_EN[15:2]: read_data[GFT_LATE_FIELDS-1:0] = tmpl_late_en;
      GFT_REG_TMPL_LATE[15:2],
      GFT_REG_TMPL_LATE[15:2] + WORD_W'(1),
      GFT_REG_TMPL_LATE[15:2] + WORD_W'(2),
      GFT_REG_TMPL_LATE[15:2] + WORD_W'(3): begin
        read_data[8:0]   = tmpl_late_offset[read_late];
        read_data[19:16] = tmpl_late_size[read_late];
      end
      GFT_REG_TMPL_COMP[15:2]: read_data[8:0] = tmpl_comp;
      GFT_REG_TMPL_DECLARED[15:2]: read_data[15:0] = tmpl_declared;
      GFT_REG_TMPL_STATUS[15:2]: begin
        read_data[0] = tmpl_req.valid;
        read_data[1] = tmpl_refused;
        read_data[31:16] = tmpl_sum;
      end
      GFT_REG_TMPL_VALID[15:2]: read_data[GFT_TEMPLATES-1:0] = tmpl_valid;
      default: begin
        // Arrays
        if (read_word[WORD_W-1:5] == GFT_REG_COUNT[15:7]) begin
          read_data = count_value;
        end else if (read_word[WORD_W-1:3] == GFT_REG_COUNT_HIGH[15:5]) begin
          read_data = count_value;
        end else if (read_word[WORD_W-1:5] == GFT_REG_SESSION_STATE[15:7]) begin
          read_data[2:0]  = sess_regs_state[read_session];
          read_data[11:8] = sess_regs_generation[read_session];
        end else if (read_word[WORD_W-1:3] == GFT_REG_TMPL_LINE[15:5]) begin
          read_data = tmpl_line[read_word[2:0]];
        end
      end
    endcase
  end

endmodule
