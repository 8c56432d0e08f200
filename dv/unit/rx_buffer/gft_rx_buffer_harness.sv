// Receive buffer under test, with the receiver's side driven from flat ports
module gft_rx_buffer_harness
  import gft_pkg::*;
  import gft_rxp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] rx_window,

    // Session configuration and commands
    input logic                     cfg_write,
    input logic [GFT_SESSION_W-1:0] cfg_session,
    input logic [              3:0] cfg_rcv_scale,
    input logic [             10:0] cfg_mss,
    input logic                     op_valid,
    input logic [              2:0] op_cmd,
    input logic [GFT_SESSION_W-1:0] op_session,

    // Receiver side
    input logic        write_valid,
    input logic        write_first,
    input logic        write_last,
    input logic [ 7:0] write_keep,
    input logic [63:0] write_data,

    input logic                     finish_valid,
    input logic [              1:0] finish_verdict,
    input logic [GFT_SESSION_W-1:0] finish_session,
    input logic [             31:0] finish_seq,
    input logic [             31:0] finish_seq_end,
    input logic [    RXP_LEN_W-1:0] finish_length,
    input logic [    RXP_LEN_W-1:0] finish_trim,

    input logic                     probe_valid,
    input logic [GFT_SESSION_W-1:0] probe_session,
    input logic [             31:0] probe_seq,
    input logic [             31:0] probe_seq_end,

    input logic                     advance_valid,
    input logic [GFT_SESSION_W-1:0] advance_session,
    input logic [    RXP_LEN_W-1:0] advance_bytes,
    input logic [             31:0] rcv_nxt_value,

    input logic                     duplicate_valid,
    input logic [GFT_SESSION_W-1:0] duplicate_session,

    input logic                     end_valid,
    input logic [GFT_SESSION_W-1:0] end_session,
    input logic                     end_errored,
    input logic [             31:0] end_right_edge,
    input logic [             31:0] end_ack,

    input logic                 release_grant,
    input logic                 release_done_valid,
    input logic                 release_done_covered,
    input logic [RXP_LEN_W-1:0] release_done_trim,

    // Status
    output logic                     ready,
    output logic                     room,
    output logic                     segment_ok,
    output logic                     ooo_ok,
    output logic [ GFT_SESSIONS-1:0] held,
    output logic                     release_valid,
    output logic [GFT_SESSION_W-1:0] release_session,
    output logic [             31:0] release_seq,
    output logic [             31:0] release_seq_end,
    output logic [ GFT_SESSIONS-1:0] busy,
    output logic                     window_update,
    output logic [GFT_SESSION_W-1:0] window_update_session,
    output logic                     delivered_event,
    output logic [              7:0] free_cells,

    // Payload stream
    output logic                     rx_tvalid,
    input  logic                     rx_tready,
    output logic [             63:0] rx_tdata,
    output logic [              7:0] rx_tkeep,
    output logic                     rx_tlast,
    output logic [GFT_SESSION_W-1:0] rx_tuser,

    // Readback of one session
    input  logic [GFT_SESSION_W-1:0] read_session,
    output logic [             15:0] read_window,
    output logic [             15:0] read_avail
);

  gft_global_cfg_t         gcfg;
  gft_session_cfg_t        cfg    [GFT_SESSIONS];
  gft_session_op_t         op;
  logic             [31:0] rcv_nxt[GFT_SESSIONS];
  logic             [15:0] window [GFT_SESSIONS];
  tcprx_rxbuf_t            req;
  rxbuf_tcprx_t            status;
  gft_events_t             events;
  gft_frame_end_t          frame_end;

  always_comb begin
    frame_end = '0;
    frame_end.valid = end_valid;
    frame_end.kind = GFT_FRAME_ACK;
    frame_end.session = end_session;
    frame_end.errored = end_errored;
    frame_end.right_edge = end_right_edge;
    frame_end.ack = end_ack;
  end

  always_comb begin
    gcfg = '0;
    gcfg.rx_window = rx_window;
    op = '{valid: op_valid, cmd: gft_session_cmd_e'(op_cmd), session: op_session};

    req = '0;
    req.write = '{
        valid: write_valid,
        first: write_first,
        last: write_last,
        keep: write_keep,
        data: write_data
    };
    req.finish = '{
        valid: finish_valid,
        verdict: rxp_verdict_e'(finish_verdict),
        session: finish_session,
        seq: finish_seq,
        seq_end: finish_seq_end,
        length: finish_length,
        trim: finish_trim
    };
    req.probe = '{
        valid: probe_valid,
        session: probe_session,
        seq: probe_seq,
        seq_end: probe_seq_end
    };
    req.advance = '{
        valid: advance_valid,
        select: advance_valid ? rxp_select(advance_session) : '0,
        bytes: advance_bytes
    };
    req.release_grant = release_grant;
    req.duplicate = duplicate_valid ? rxp_select(duplicate_session) : '0;
    req.release_done = '{
        valid: release_done_valid,
        covered: release_done_covered,
        trim: release_done_trim
    };
  end

  // The receiver writes rcv_nxt in the cycle it advances the window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int session = 0; session < GFT_SESSIONS; session++) begin
        cfg[session] <= '0;
        rcv_nxt[session] <= '0;
      end
    end else begin
      if (cfg_write) begin
        cfg[cfg_session].rcv_scale <= cfg_rcv_scale;
        cfg[cfg_session].mss <= cfg_mss;
      end
      if (advance_valid) begin
        rcv_nxt[advance_session] <= rcv_nxt_value;
      end
      if (op_valid && op_cmd == 3'(GFT_CMD_ACTIVATE)) begin
        rcv_nxt[op_session] <= rcv_nxt_value;
      end
    end
  end

  gft_rx_buffer u_rx_buffer (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .rxbuf_all_ready           (ready),
      .regs_rxbuf_gcfg           (gcfg),
      .sess_rxbuf_cfg            (cfg),
      .sess_rxbuf_op             (op),
      .tcprx_rxbuf_req           (req),
      .rxbuf_tcprx_status        (status),
      .tcprx_rxbuf_rcv_nxt       (rcv_nxt),
      .frame_rxbuf_frame_end     (frame_end),
      .rxbuf_all_window          (window),
      .rxbuf_tcptx_window_update (window_update),
      .rxbuf_tcptx_window_session(window_update_session),
      .rxbuf_sess_busy           (busy),
      .rxbuf_stg_tvalid          (rx_tvalid),
      .stg_rxbuf_tready          (rx_tready),
      .rxbuf_stg_tdata           (rx_tdata),
      .rxbuf_stg_tkeep           (rx_tkeep),
      .rxbuf_stg_tlast           (rx_tlast),
      .rxbuf_stg_tuser           (rx_tuser),
      .rxbuf_regs_events         (events)
  );

  assign room = status.room;
  assign segment_ok = status.segment_ok;
  assign ooo_ok = status.ooo_ok;
  assign held = status.held;
  assign release_valid = status.release_req.valid;
  assign release_session = status.release_req.session;
  assign release_seq = status.release_req.seq;
  assign release_seq_end = status.release_req.seq_end;
  assign delivered_event = events.rx_delivered_segment;
  assign free_cells = 8'(u_rx_buffer.ring_tail_q - u_rx_buffer.ring_head_q);
  assign read_window = window[read_session];
  assign read_avail = status.avail[read_session];

endmodule
