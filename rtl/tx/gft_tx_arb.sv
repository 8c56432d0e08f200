// Transmit arbiter. An order from the strategy port passes straight through
// to the frame builder in its accept cycle. The other frames are picked one
// at a time while the frame builder can take one: a request past its wait
// bound first, then pure ACKs, retransmissions and host frames, round-robin
// over sessions within a class. A retransmission first looks up and locks
// its session's head message in the pool.
module gft_tx_arb
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only some fields of the shared structs below are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_global_cfg_t regs_arb_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  tcptx_arb_t tcptx_arb_req,
    output arb_tcptx_t arb_tcptx_grant,
    output arb_pool_t  arb_pool_req,
    input  pool_arb_t  pool_arb_message,
    input  logic       slow_arb_host_pending,

    output logic           arb_frame_cmd_valid,
    output gft_frame_cmd_t arb_frame_cmd,
    input  logic           frame_arb_ready,

    /* verilator lint_off UNUSEDSIGNAL */
    input gft_frame_end_t frame_arb_frame_end
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned AGE_W = 16;
  localparam int unsigned HOLD_CYCLES = 16;
  localparam int unsigned HOST_QUIET = 3;

  typedef enum logic [1:0] {
    CLASS_ACK = 2'd0,
    CLASS_RETRANS = 2'd1,
    CLASS_HOST = 2'd2
  } class_e;

  typedef enum logic [1:0] {
    PICK = 2'd0,
    BUILD = 2'd1,
    LOOKUP = 2'd2,
    PRESENT = 2'd3
  } arb_state_e;

  // Round-robin pick: first request at or above the pointer, else the first
  function automatic logic [GFT_SESSION_W-1:0] rr_pick(input logic [GFT_SESSIONS-1:0] requests,
                                                       input logic [GFT_SESSION_W-1:0] pointer);
    logic [ GFT_SESSIONS-1:0] above;
    logic [GFT_SESSION_W-1:0] pick;
    above = requests & ~((GFT_SESSIONS'(1) << pointer) - 1'b1);
    pick  = '0;
    for (int s = GFT_SESSIONS - 1; s >= 0; s--) begin
      if (requests[s]) begin
        pick = GFT_SESSION_W'(s);
      end
    end
    for (int s = GFT_SESSIONS - 1; s >= 0; s--) begin
      if (above[s]) begin
        pick = GFT_SESSION_W'(s);
      end
    end
    return pick;
  endfunction

  arb_state_e                    state;

  // Request state
  logic       [GFT_SESSIONS-1:0] retrans_pending;
  logic       [GFT_SESSIONS-1:0] cut_pending;
  logic       [GFT_SESSIONS-1:0] cut_in_flight;
  logic       [GFT_SESSIONS-1:0] reissue;
  logic       [GFT_SESSIONS-1:0] probe_pending;
  logic       [GFT_SESSIONS-1:0] ack_in_flight;
  logic       [             1:0] ack_flight_count[GFT_SESSIONS];
  logic       [GFT_SESSIONS-1:0] ack_granted_q;
  logic       [GFT_SESSIONS-1:0] probe_in_flight;
  logic       [GFT_SESSIONS-1:0] retrans_in_flight;
  logic                          host_in_flight;
  logic       [             1:0] host_quiet;
  logic       [             4:0] retrans_hold;

  logic       [GFT_SESSIONS-1:0] ack_requests;
  logic       [GFT_SESSIONS-1:0] retrans_requests;
  logic                          host_request;

  // The request side counts pure ACKs in flight itself and asks only for
  // more, so a session may have a second one granted while the first is on
  // the wire. Its count lags a grant by a cycle, which the grant mask covers.
  // A probe still waits until no pure ACK of its session is in flight.
  assign ack_requests = ((tcptx_arb_req.ack_due & ~ack_granted_q & ~probe_in_flight)
                         | (probe_pending & ~ack_in_flight)) & tcptx_arb_req.open;
  assign retrans_requests = (retrans_hold == '0)
                            ? ((retrans_pending | cut_pending) & tcptx_arb_req.open & ~retrans_in_flight) : '0;
  assign host_request = slow_arb_host_pending && !host_in_flight && (host_quiet == '0);

  // Wait ages and bounds
  logic [       AGE_W-1:0] ack_age           [GFT_SESSIONS];
  logic [       AGE_W-1:0] retrans_age       [GFT_SESSIONS];
  logic [       AGE_W-1:0] host_age;
  logic [GFT_SESSIONS-1:0] ack_over;
  logic [GFT_SESSIONS-1:0] retrans_over;
  logic                    host_over;
  logic [GFT_SESSIONS-1:0] ack_over_next;
  logic [GFT_SESSIONS-1:0] retrans_over_next;
  logic                    host_over_next;
  logic                    host_end_good;

  assign host_end_good = frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_HOST)
                      && !frame_arb_frame_end.flushed && !frame_arb_frame_end.errored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_age <= '0;
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        ack_age[s] <= '0;
        retrans_age[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        // A granted pure ACK keeps its age until it ends, since a yield asks
        // again and must not start over.
        if (!tcptx_arb_req.open[s] || !(tcptx_arb_req.ack_due[s] || ack_in_flight[s]
                                        || probe_pending[s] || probe_in_flight[s])) begin
          ack_age[s] <= '0;
        end else if (ack_age[s] != '1) begin
          ack_age[s] <= ack_age[s] + 1'b1;
        end
        if (!tcptx_arb_req.open[s] || !(retrans_pending[s] || cut_pending[s] || retrans_in_flight[s])) begin
          retrans_age[s] <= '0;
        end else if (retrans_age[s] != '1) begin
          retrans_age[s] <= retrans_age[s] + 1'b1;
        end
      end
      // The FIFO drops its pending flag once the frame builder reads a
      // granted frame, and a yield rewinds and raises it again, so a granted
      // host frame keeps its age until it is sent.
      if (host_end_good || !(slow_arb_host_pending || host_in_flight)) begin
        host_age <= '0;
      end else if (host_age != '1) begin
        host_age <= host_age + 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      ack_over_next[s] = ack_age[s] >= regs_arb_gcfg.ack_bound;
      retrans_over_next[s] = retrans_age[s] >= regs_arb_gcfg.retrans_bound;
    end
    host_over_next = host_age >= regs_arb_gcfg.host_bound;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_over <= '0;
      retrans_over <= '0;
      host_over <= 1'b0;
    end else begin
      ack_over <= ack_over_next;
      retrans_over <= retrans_over_next;
      host_over <= host_over_next;
    end
  end

  // Class and session pick
  logic   [GFT_SESSION_W-1:0] ack_pointer;
  logic   [GFT_SESSION_W-1:0] retrans_pointer;
  logic   [ GFT_SESSIONS-1:0] ack_late;
  logic   [ GFT_SESSIONS-1:0] retrans_late;
  logic                       pick_valid;
  class_e                     pick_class;
  logic   [GFT_SESSION_W-1:0] pick_session;
  logic                       pick_over;

  assign ack_late = ack_requests & ack_over;
  assign retrans_late = retrans_requests & retrans_over;

  always_comb begin
    pick_valid = 1'b1;
    pick_class = CLASS_ACK;
    pick_session = '0;
    pick_over = 1'b1;
    if (|ack_late) begin
      pick_session = rr_pick(ack_late, ack_pointer);
    end else if (|retrans_late) begin
      pick_class   = CLASS_RETRANS;
      pick_session = rr_pick(retrans_late, retrans_pointer);
    end else if (host_request && host_over) begin
      pick_class = CLASS_HOST;
    end else begin
      pick_over = 1'b0;
      if (|ack_requests) begin
        pick_session = rr_pick(ack_requests, ack_pointer);
      end else if (|retrans_requests) begin
        pick_class   = CLASS_RETRANS;
        pick_session = rr_pick(retrans_requests, retrans_pointer);
      end else if (host_request) begin
        pick_class = CLASS_HOST;
      end else begin
        pick_valid = 1'b0;
      end
    end
  end

  // Picked request
  class_e                             chosen_class;
  logic           [GFT_SESSION_W-1:0] chosen_session;
  logic                               chosen_over;
  logic                               chosen_probe;
  logic                               chosen_cut;
  gft_frame_cmd_t                     command;
  logic                               grant;
  logic                               pool_answer;
  logic                               present_bounded;
  logic                               present_ready;
  logic                               present_drop;

  // An unbounded frame granted while an order waits would lose the next
  // start to that order and could sit there past its own bound, so it is
  // not granted then. It goes back to the pick instead, so that a request
  // of another session already past its bound is not stuck behind it, and
  // a retransmission gives back the lock its lookup took.
  assign pool_answer = (state == LOOKUP) && pool_arb_message.valid;
  assign present_ready = (state == PRESENT) && frame_arb_ready
                      && (present_bounded || !tcptx_arb_req.order_waiting);
  assign grant = present_ready && !tcptx_arb_req.order_valid;
  assign present_drop = (state == PRESENT) && !present_bounded && tcptx_arb_req.order_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PICK;
      chosen_class <= CLASS_ACK;
      chosen_session <= '0;
      chosen_over <= 1'b0;
      chosen_probe <= 1'b0;
      chosen_cut <= 1'b0;
    end else begin
      case (state)
        PICK: begin
          if (pick_valid && frame_arb_ready && (pick_over || !tcptx_arb_req.order_waiting)) begin
            state <= BUILD;
            chosen_class <= pick_class;
            chosen_session <= pick_session;
            chosen_over <= pick_over;
            chosen_probe <= probe_pending[pick_session] && !ack_in_flight[pick_session];
            chosen_cut <= cut_pending[pick_session];
          end
        end
        BUILD: begin
          state <= (chosen_class == CLASS_RETRANS) ? LOOKUP : PRESENT;
        end
        LOOKUP: begin
          if (pool_arb_message.valid) begin
            state <= pool_arb_message.present ? PRESENT : PICK;
          end
        end
        PRESENT: begin
          if (grant || present_drop) begin
            state <= PICK;
          end
        end
        default: state <= PICK;
      endcase
    end
  end

  // Command of the picked frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command <= '0;
    end else if (state == BUILD) begin
      command <= '0;
      command.session <= chosen_session;
      command.probe <= chosen_probe;
      case (chosen_class)
        CLASS_ACK: begin
          command.kind <= GFT_FRAME_ACK;
          command.seq  <= tcptx_arb_req.ack_seq[chosen_session] - 32'(chosen_probe);
        end
        CLASS_RETRANS: begin
          command.kind  <= GFT_FRAME_RETRANS;
          command.probe <= 1'b0;
        end
        default: begin
          command.kind <= GFT_FRAME_HOST;
          command.session <= '0;
          command.probe <= 1'b0;
        end
      endcase
    end else if (pool_answer) begin
      command.seq <= pool_arb_message.message.seq;
      command.length <= pool_arb_message.message.length;
      command.payload_sum <= pool_arb_message.message.payload_sum;
      command.start_lane4 <= pool_arb_message.message.start_lane4;
      command.cells <= pool_arb_message.message.cells;
    end
  end

  // A frame granted past its bound never yields, so bounded follows the age
  // up to the grant.
  //
  // The chosen request's flag is selected a cycle ahead from the flags' next
  // values, to keep the session mux off the command valid. Only PRESENT reads
  // it, and the choice is already fixed in the BUILD or LOOKUP cycle before.
  logic present_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_over <= 1'b0;
    end else begin
      case (chosen_class)
        CLASS_ACK: present_over <= ack_over_next[chosen_session];
        CLASS_RETRANS: present_over <= retrans_over_next[chosen_session];
        default: present_over <= host_over_next;
      endcase
    end
  end

  assign present_bounded = chosen_over || present_over;

  always_comb begin
    if (tcptx_arb_req.order_valid) begin
      arb_frame_cmd_valid = 1'b1;
      arb_frame_cmd = tcptx_arb_req.order;
    end else begin
      arb_frame_cmd_valid = present_ready;
      arb_frame_cmd = command;
      arb_frame_cmd.bounded = present_bounded;
    end
  end

  // Pool lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_pool_req <= '0;
    end else begin
      arb_pool_req.valid <= (state == BUILD) && (chosen_class == CLASS_RETRANS);
      arb_pool_req.session <= chosen_session;
      arb_pool_req.lock <= 1'b1;
      arb_pool_req.reissue <= reissue[chosen_session];
      arb_pool_req.unlock <= present_drop && (chosen_class == CLASS_RETRANS);
      arb_pool_req.cut <= chosen_cut;
    end
  end

  // Grant report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_tcptx_grant <= '0;
    end else begin
      arb_tcptx_grant.valid <= grant;
      arb_tcptx_grant.kind <= command.kind;
      arb_tcptx_grant.probe <= command.probe;
      arb_tcptx_grant.session <= command.session;
    end
  end

  // Pointers and hold-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pointer <= '0;
      retrans_pointer <= '0;
      retrans_hold <= '0;
      host_quiet <= '0;
    end else begin
      if (grant && (chosen_class == CLASS_ACK)) begin
        ack_pointer <= chosen_session + 1'b1;
      end
      if ((grant && (chosen_class == CLASS_RETRANS)) || (pool_answer && !pool_arb_message.present)) begin
        retrans_pointer <= chosen_session + 1'b1;
      end
      // Ask the pool again only after a pause when the head is held.
      if (pool_answer && pool_arb_message.hold) begin
        retrans_hold <= 5'(HOLD_CYCLES);
      end else if (retrans_hold != '0) begin
        retrans_hold <= retrans_hold - 1'b1;
      end
      // The host FIFO needs a few cycles to drop a sent frame from its
      // pending flag.
      if (frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_HOST)) begin
        host_quiet <= 2'(HOST_QUIET);
      end else if (host_quiet != '0) begin
        host_quiet <= host_quiet - 1'b1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      ack_in_flight[s] = ack_flight_count[s] != '0;
    end
  end

  // Pending and in-flight frames per session
  logic end_ack;
  logic end_retrans;
  logic end_redo;
  logic end_order_cut;

  assign end_ack = frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_ACK);
  assign end_retrans = frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_RETRANS);
  assign end_redo = frame_arb_frame_end.flushed || frame_arb_frame_end.errored;

  // A committed order cut on the wire asks at once for a retransmission of
  // its own message, which the pool keeps as its session's cut message. The
  // pool holds the lookup until the muted run has completed the copy, and
  // the frame builder holds the grant until the link is back. An order cut
  // before its commit point sent nothing that counts, so it asks for nothing.
  assign end_order_cut = frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_ORDER)
                      && frame_arb_frame_end.errored && !frame_arb_frame_end.flushed
                      && frame_arb_frame_end.committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrans_pending <= '0;
      cut_pending <= '0;
      cut_in_flight <= '0;
      reissue <= '0;
      probe_pending <= '0;
      ack_granted_q <= '0;
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        ack_flight_count[s] <= '0;
      end
      probe_in_flight <= '0;
      retrans_in_flight <= '0;
      host_in_flight <= 1'b0;
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic granted_here;
        logic ended_here;
        logic chosen_here;
        granted_here = grant && (chosen_session == GFT_SESSION_W'(s));
        ack_granted_q[s] <= granted_here && (chosen_class == CLASS_ACK);
        chosen_here  = chosen_session == GFT_SESSION_W'(s);
        ended_here   = frame_arb_frame_end.session == GFT_SESSION_W'(s);

        // Pure ACKs and probes. A probe is only granted with no pure ACK of
        // its session in flight, so it is always the one that ends next.
        if (granted_here && (chosen_class == CLASS_ACK)) begin
          if (!(end_ack && ended_here)) begin
            ack_flight_count[s] <= ack_flight_count[s] + 1'b1;
          end
          probe_in_flight[s] <= chosen_probe;
          if (chosen_probe) begin
            probe_pending[s] <= 1'b0;
          end
        end else if (end_ack && ended_here) begin
          if (ack_flight_count[s] != '0) begin
            ack_flight_count[s] <= ack_flight_count[s] - 1'b1;
          end
          probe_in_flight[s] <= 1'b0;
          if (end_redo && probe_in_flight[s]) begin
            probe_pending[s] <= 1'b1;
          end
        end
        if (tcptx_arb_req.probe_set[s]) begin
          probe_pending[s] <= 1'b1;
        end

        // Retransmissions, of the head or of the cut message. The cut one
        // goes first when both are asked for.
        if (granted_here && (chosen_class == CLASS_RETRANS)) begin
          retrans_in_flight[s] <= 1'b1;
          cut_in_flight[s] <= chosen_cut;
          if (chosen_cut) begin
            cut_pending[s] <= 1'b0;
          end else begin
            retrans_pending[s] <= 1'b0;
            reissue[s] <= 1'b0;
          end
        end else if (end_retrans && ended_here) begin
          retrans_in_flight[s] <= 1'b0;
          if (end_redo && cut_in_flight[s]) begin
            cut_pending[s] <= 1'b1;
          end else if (end_redo) begin
            retrans_pending[s] <= 1'b1;
            reissue[s] <= 1'b1;
          end
        end
        // A head lookup given back before its grant asks again as a reissue,
        // so it is dropped if an ACK has moved the head meanwhile.
        if (present_drop && (chosen_class == CLASS_RETRANS) && chosen_here && !chosen_cut) begin
          reissue[s] <= 1'b1;
        end
        if (pool_answer && chosen_here && !pool_arb_message.present && !pool_arb_message.hold) begin
          if (chosen_cut) begin
            cut_pending[s] <= 1'b0;
          end else begin
            retrans_pending[s] <= 1'b0;
            reissue[s] <= 1'b0;
          end
        end
        if (tcptx_arb_req.retrans_set[s]) begin
          retrans_pending[s] <= 1'b1;
          reissue[s] <= 1'b0;
        end
        if (end_order_cut && ended_here) begin
          cut_pending[s] <= 1'b1;
        end

        if (!tcptx_arb_req.open[s]) begin
          probe_pending[s] <= 1'b0;
          retrans_pending[s] <= 1'b0;
          cut_pending[s] <= 1'b0;
          reissue[s] <= 1'b0;
        end
      end

      if (grant && (chosen_class == CLASS_HOST)) begin
        host_in_flight <= 1'b1;
      end else if (frame_arb_frame_end.valid && (frame_arb_frame_end.kind == GFT_FRAME_HOST)) begin
        host_in_flight <= 1'b0;
      end
    end
  end

endmodule
