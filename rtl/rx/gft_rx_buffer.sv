// Receive buffer: 128 cells of 128 bytes in one single-port RAM.
// Payload words are gathered into 256-bit lines and written as they arrive,
// taking cells from a free ring through a speculative head that is kept when
// the segment is delivered or held and rewound when it is dropped. The
// verdict of a segment always comes before the next segment takes a cell.
// Delivered and dropped segments go through one queue to the read side,
// which streams the payload and returns the cells to the ring.
module gft_rx_buffer
  import gft_pkg::*;
  import gft_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic rxbuf_all_ready,

    // Only the receive window size is read from the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_global_cfg_t  regs_rxbuf_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input gft_session_cfg_t sess_rxbuf_cfg [GFT_SESSIONS],
    input gft_session_op_t  sess_rxbuf_op,

    input tcprx_rxbuf_t tcprx_rxbuf_req,
    output rxbuf_tcprx_t rxbuf_tcprx_status,
    input logic [31:0] tcprx_rxbuf_rcv_nxt[GFT_SESSIONS],
    input gft_frame_end_t frame_rxbuf_frame_end,

    output logic [             15:0] rxbuf_all_window          [GFT_SESSIONS],
    output logic                     rxbuf_tcptx_window_update,
    output logic [GFT_SESSION_W-1:0] rxbuf_tcptx_window_session,
    output logic [ GFT_SESSIONS-1:0] rxbuf_sess_busy,

    output logic                     rxbuf_stg_tvalid,
    input  logic                     stg_rxbuf_tready,
    output logic [             63:0] rxbuf_stg_tdata,
    output logic [              7:0] rxbuf_stg_tkeep,
    output logic                     rxbuf_stg_tlast,
    output logic [GFT_SESSION_W-1:0] rxbuf_stg_tuser,

    output gft_events_t rxbuf_regs_events
);

  localparam int unsigned RAM_ADDR_W = $clog2(RXP_RAM_DEPTH);
  localparam int unsigned RING_W = GFT_RX_CELL_W + 1;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(RXP_QUEUE_DEPTH) + 1;
  localparam int unsigned AVAIL_W = RXP_AVAIL_W;

  // Initialization sweep
  logic [RING_W-1:0] sweep_q;
  logic              ready;

  assign ready = sweep_q == RING_W'(GFT_RX_CELLS);
  assign rxbuf_all_ready = ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else if (!ready) begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  // Free ring
  logic [       RING_W-1:0] ring_head_q;
  logic [       RING_W-1:0] ring_spec_q;
  logic [       RING_W-1:0] ring_tail_q;
  logic                     ring_read_enable;
  logic [GFT_RX_CELL_W-1:0] ring_read_data;
  logic                     ring_write_enable;
  logic [GFT_RX_CELL_W-1:0] ring_write_data;
  logic                     free_valid_q;
  logic                     free_pending_q;
  logic                     free_push;
  logic [GFT_RX_CELL_W-1:0] free_cell;
  logic                     allocate;
  logic                     commit;
  logic                     rewind;

  assign ring_write_enable = ready ? free_push : 1'b1;
  assign ring_write_data = ready ? free_cell : sweep_q[GFT_RX_CELL_W-1:0];
  assign ring_read_enable = ready && !free_valid_q && !free_pending_q
                            && ring_spec_q != ring_tail_q && !allocate && !rewind;

  gft_ram_1r1w #(
      .WIDTH(GFT_RX_CELL_W),
      .DEPTH(GFT_RX_CELLS)
  ) u_free_ring (
      .clk    (clk),
      .rd_en  (ring_read_enable),
      .rd_addr(ring_spec_q[GFT_RX_CELL_W-1:0]),
      .rd_data(ring_read_data),
      .wr_en  (ring_write_enable),
      .wr_addr(ring_tail_q[GFT_RX_CELL_W-1:0]),
      .wr_data(ring_write_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q <= '0;
      ring_spec_q <= '0;
      ring_tail_q <= '0;
      free_valid_q <= 1'b0;
      free_pending_q <= 1'b0;
    end else begin
      if (ring_write_enable) begin
        ring_tail_q <= ring_tail_q + 1'b1;
      end
      free_pending_q <= ring_read_enable;
      free_valid_q   <= (free_valid_q || free_pending_q) && !allocate && !rewind;
      if (rewind) begin
        ring_spec_q <= ring_head_q;
      end else if (allocate) begin
        ring_spec_q <= ring_spec_q + 1'b1;
      end
      if (commit) begin
        ring_head_q <= ring_spec_q;
      end
    end
  end

  // Write side
  /* verilator lint_off UNUSEDSIGNAL */
  // The segment length says which bytes count, so keep is not stored
  rxp_write_t                           write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [              7:0]       word_index_q;
  logic       [              7:0]       word_index;
  logic       [              2:0][63:0] gather_q;
  logic                                 line_write;
  logic                                 cell_start;
  logic                                 open_q;
  logic                                 fail_q;
  logic       [GFT_RX_CELL_W-1:0]       head_q;
  logic       [GFT_RX_CELL_W-1:0]       cell_q;
  logic       [GFT_RX_CELL_W-1:0]       line_cell;
  logic       [   GFT_WORD_W-1:0]       line_data;
  logic                                 link_write;
  logic                                 segment_start;
  logic                                 link_read_enable;
  logic       [GFT_RX_CELL_W-1:0]       link_read_cell;
  logic       [GFT_RX_CELL_W-1:0]       link_read_next;

  assign write = tcprx_rxbuf_req.write;
  assign word_index = write.first ? '0 : word_index_q;
  assign line_write = write.valid && (word_index[1:0] == 2'd3 || write.last)
                      && !(open_q && fail_q && !segment_start);
  assign cell_start = word_index[3:2] == 2'd0;
  assign segment_start = word_index[7:2] == '0;
  assign allocate = line_write && cell_start && free_valid_q;
  assign line_cell = cell_start ? ring_read_data : cell_q;
  assign link_write = allocate && !segment_start;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      if (lane == int'(word_index[1:0])) begin
        line_data[64*lane+:64] = write.data;
      end else if (lane < int'(word_index[1:0])) begin
        line_data[64*lane+:64] = gather_q[lane];
      end else begin
        line_data[64*lane+:64] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write.valid && word_index[1:0] != 2'd3) begin
      gather_q[word_index[1:0]] <= write.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index_q <= '0;
      open_q <= 1'b0;
      fail_q <= 1'b0;
      head_q <= '0;
      cell_q <= '0;
    end else begin
      if (write.valid) begin
        word_index_q <= word_index + 1'b1;
      end
      if (line_write && cell_start) begin
        cell_q <= ring_read_data;
        if (segment_start) begin
          open_q <= 1'b1;
          fail_q <= !free_valid_q;
          head_q <= ring_read_data;
        end else begin
          fail_q <= fail_q || !free_valid_q;
        end
      end else if (tcprx_rxbuf_req.finish.valid) begin
        open_q <= 1'b0;
        fail_q <= 1'b0;
      end
    end
  end

  gft_ram_1r1w #(
      .WIDTH(GFT_RX_CELL_W),
      .DEPTH(GFT_RX_CELLS)
  ) u_link (
      .clk    (clk),
      .rd_en  (link_read_enable),
      .rd_addr(link_read_cell),
      .rd_data(link_read_next),
      .wr_en  (link_write),
      .wr_addr(cell_q),
      .wr_data(ring_read_data)
  );

  // Verdict of the open segment
  rxp_finish_t finish;
  logic        keep_segment;

  assign finish = tcprx_rxbuf_req.finish;
  assign keep_segment = open_q && !fail_q && finish.verdict != RXP_DISCARD;
  assign commit = finish.valid && keep_segment;
  assign rewind = finish.valid && open_q && !keep_segment;

  // Payload RAM
  logic                  ram_read_request;
  logic [RAM_ADDR_W-1:0] ram_read_address;
  logic                  ram_read_grant;
  logic [GFT_WORD_W-1:0] ram_read_data;
  logic                  line_write_enable;

  assign line_write_enable = line_write && (!cell_start || free_valid_q);
  assign ram_read_grant = ram_read_request && !line_write_enable;

  gft_ram_sp #(
      .WIDTH(GFT_WORD_W),
      .DEPTH(RXP_RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (line_write_enable || ram_read_grant),
      .we   (line_write_enable),
      .addr (line_write_enable ? {line_cell, word_index[3:2]} : ram_read_address),
      .wdata(line_data),
      .rdata(ram_read_data)
  );

  // Delivery queue
  rxp_desc_t                             queue_push_desc;
  logic                                  queue_push;
  rxp_desc_t                             queue_head;
  logic                                  queue_empty;
  logic                                  queue_pop;
  logic              [QUEUE_LEVEL_W-1:0] queue_level;
  logic                                  queue_room;
  /* verilator lint_off UNUSEDSIGNAL */
  // The receiver checks room before every push; the checker watches this
  logic                                  queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  ooo_drop_valid;
  logic              [GFT_RX_CELL_W-1:0] ooo_drop_head;
  logic              [    RXP_LEN_W-1:0] ooo_drop_length;
  logic                                  ooo_drop_take;
  logic              [GFT_RX_CELL_W-1:0] ooo_release_head;
  logic              [    RXP_LEN_W-1:0] ooo_release_length;
  logic              [GFT_SESSION_W-1:0] release_session_q;
  rxp_release_done_t                     release_done;
  logic                                  deliver;

  assign queue_room = queue_level < QUEUE_LEVEL_W'(RXP_QUEUE_DEPTH - RXP_QUEUE_SPARE);
  assign release_done = tcprx_rxbuf_req.release_done;
  assign deliver = commit && finish.verdict == RXP_DELIVER;
  assign ooo_drop_take = ooo_drop_valid && !deliver && !release_done.valid && queue_room;

  always_comb begin
    queue_push = 1'b1;
    queue_push_desc = '0;
    if (deliver) begin
      queue_push_desc = '{
          discard: 1'b0,
          session: finish.session,
          head: head_q,
          trim: finish.trim,
          length: finish.length
      };
    end else if (release_done.valid) begin
      queue_push_desc = '{
          discard: release_done.covered,
          session: release_session_q,
          head: ooo_release_head,
          trim: release_done.trim,
          length: ooo_release_length
      };
    end else if (ooo_drop_take) begin
      queue_push_desc = '{
          discard: 1'b1,
          session: '0,
          head: ooo_drop_head,
          trim: '0,
          length: ooo_drop_length
      };
    end else begin
      queue_push = 1'b0;
    end
  end

  gft_fifo #(
      .WIDTH($bits(rxp_desc_t)),
      .DEPTH(RXP_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_push_desc),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  // Out-of-order table
  rxp_release_t                    ooo_release_req;
  logic                            ooo_probe_ok;
  logic         [GFT_SESSIONS-1:0] ooo_held;
  logic         [GFT_SESSIONS-1:0] ooo_busy;
  logic         [GFT_SESSIONS-1:0] segments_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_session_q <= '0;
    end else if (tcprx_rxbuf_req.release_grant) begin
      release_session_q <= ooo_release_req.session;
    end
  end

  gft_rx_ooo u_ooo (
      .clk                (clk),
      .rst_n              (rst_n),
      .sess_rxbuf_op      (sess_rxbuf_op),
      .tcprx_rxbuf_rcv_nxt(tcprx_rxbuf_rcv_nxt),
      .ooo_probe          (tcprx_rxbuf_req.probe),
      .ooo_probe_ok       (ooo_probe_ok),
      .ooo_insert_valid   (commit && finish.verdict == RXP_HOLD),
      .ooo_insert_session (finish.session),
      .ooo_insert_seq     (finish.seq),
      .ooo_insert_seq_end (finish.seq_end),
      .ooo_insert_head    (head_q),
      .ooo_insert_length  (finish.length),
      .ooo_release_allowed(queue_room),
      .ooo_release_req    (ooo_release_req),
      .ooo_release_grant  (tcprx_rxbuf_req.release_grant),
      .ooo_release_done   (release_done.valid),
      .ooo_release_head   (ooo_release_head),
      .ooo_release_length (ooo_release_length),
      .ooo_drop_valid     (ooo_drop_valid),
      .ooo_drop_head      (ooo_drop_head),
      .ooo_drop_length    (ooo_drop_length),
      .ooo_drop_take      (ooo_drop_take),
      .ooo_held           (ooo_held),
      .ooo_busy           (ooo_busy)
  );

  // Read side
  logic                     drain_valid;
  logic [GFT_SESSION_W-1:0] drain_session;
  logic [              3:0] drain_bytes;
  logic                     drain_last;

  gft_rx_buffer_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .queue_desc      (queue_head),
      .queue_empty     (queue_empty),
      .queue_pop       (queue_pop),
      .ram_read_request(ram_read_request),
      .ram_read_address(ram_read_address),
      .ram_read_grant  (ram_read_grant),
      .ram_read_data   (ram_read_data),
      .link_read_enable(link_read_enable),
      .link_read_cell  (link_read_cell),
      .link_read_next  (link_read_next),
      .free_push       (free_push),
      .free_cell       (free_cell),
      .rxbuf_stg_tvalid(rxbuf_stg_tvalid),
      .stg_rxbuf_tready(stg_rxbuf_tready),
      .rxbuf_stg_tdata (rxbuf_stg_tdata),
      .rxbuf_stg_tkeep (rxbuf_stg_tkeep),
      .rxbuf_stg_tlast (rxbuf_stg_tlast),
      .rxbuf_stg_tuser (rxbuf_stg_tuser),
      .drain_valid     (drain_valid),
      .drain_session   (drain_session),
      .drain_bytes     (drain_bytes),
      .drain_last      (drain_last)
  );

  // Window accounting. The size from the registers and the drained bytes
  // enter a cycle late, which only delays the window opening, to keep the
  // input paths out of the per-session adders.
  logic         [             15:0] size_q;
  logic signed  [      AVAIL_W-1:0] size_delta_q;
  logic                             drained_q;
  logic         [GFT_SESSION_W-1:0] drained_session_q;
  logic         [ GFT_SESSIONS-1:0] drained_select_q;
  logic         [              3:0] drained_bytes_q;
  logic                             drained_last_q;
  logic         [              7:0] segments_q          [GFT_SESSIONS];
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the checker, which skips the edge check in a hold
  logic         [ GFT_SESSIONS-1:0] window_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GFT_SESSIONS-1:0][15:0] window_bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q <= '0;
      size_delta_q <= '0;
      drained_q <= 1'b0;
      drained_session_q <= '0;
      drained_select_q <= '0;
      drained_bytes_q <= '0;
      drained_last_q <= 1'b0;
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        segments_q[session] <= '0;
      end
    end else begin
      size_q <= regs_rxbuf_gcfg.rx_window;
      size_delta_q <= AVAIL_W'(regs_rxbuf_gcfg.rx_window) - AVAIL_W'(size_q);
      drained_q <= drain_valid;
      drained_session_q <= drain_session;
      drained_select_q <= drain_valid ? rxp_select(drain_session) : '0;
      drained_bytes_q <= drain_bytes;
      drained_last_q <= drain_valid && drain_last;
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        if (queue_push && !queue_push_desc.discard
            && queue_push_desc.session == GFT_SESSION_W'(session)) begin
          if (!(drained_last_q && drained_session_q == GFT_SESSION_W'(session))) begin
            segments_q[session] <= segments_q[session] + 1'b1;
          end
        end else if (drained_last_q && drained_session_q == GFT_SESSION_W'(session)) begin
          segments_q[session] <= segments_q[session] - 1'b1;
        end
      end
    end
  end

  gft_rx_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .window_size          (size_q),
      .window_size_delta    (size_delta_q),
      .sess_rxbuf_cfg       (sess_rxbuf_cfg),
      .sess_rxbuf_op        (sess_rxbuf_op),
      .advance              (tcprx_rxbuf_req.advance),
      .duplicate            (tcprx_rxbuf_req.duplicate),
      .tcprx_rxbuf_rcv_nxt  (tcprx_rxbuf_rcv_nxt),
      .frame_end            (frame_rxbuf_frame_end),
      .drained              (drained_q),
      .drained_session      (drained_session_q),
      .drained_select       (drained_select_q),
      .drained_bytes        (drained_bytes_q),
      .window_field         (rxbuf_all_window),
      .window_bytes         (window_bytes),
      .window_hold          (window_hold),
      .window_update        (rxbuf_tcptx_window_update),
      .window_update_session(rxbuf_tcptx_window_session)
  );

  // Queued payload, reached held segments and segments still being decided
  assign rxbuf_sess_busy = segments_busy | ooo_busy | tcprx_rxbuf_req.pending;

  always_comb begin
    for (int session = 0; session < GFT_SESSIONS; session++) begin
      segments_busy[session] = segments_q[session] != '0;
    end
  end

  // Status to the receiver
  always_comb begin
    rxbuf_tcprx_status.room = queue_room;
    rxbuf_tcprx_status.segment_ok = !(open_q && fail_q);
    rxbuf_tcprx_status.ooo_ok = ooo_probe_ok;
    rxbuf_tcprx_status.held = ooo_held;
    rxbuf_tcprx_status.release_req = ooo_release_req;
    rxbuf_tcprx_status.avail = window_bytes;
  end

  always_comb begin
    rxbuf_regs_events = '0;
    rxbuf_regs_events.rx_delivered_segment = queue_push && !queue_push_desc.discard;
  end

endmodule
