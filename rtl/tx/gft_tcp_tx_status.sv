// Per-session transmit status shared by the arm stage, the timers and the
// arbiter. We keep the peer-window room of every session in registers, track
// the longest valid template for the persist timer, pick the sequence number
// that a pure ACK carries, and mark a session busy while any of its frames is
// in flight.
module gft_tcp_tx_status
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gft_template_info_t frame_tcptx_template_info[GFT_TEMPLATES],

    input logic [31:0] tcprx_tcptx_snd_una[GFT_SESSIONS],
    input logic [31:0] tcprx_tcptx_snd_wnd[GFT_SESSIONS],
    input logic [31:0] tcptx_all_snd_nxt  [GFT_SESSIONS],

    input logic                     held_valid,
    input logic [GFT_SESSION_W-1:0] held_session,
    input logic [             31:0] held_seq,
    input logic [ GFT_SESSIONS-1:0] order_busy,

    // Only some fields of the shared structs below are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input arb_tcptx_t     arb_tcptx_grant,
    input gft_frame_end_t frame_tcptx_frame_end,
    input pool_tcptx_t    pool_tcptx_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [  GFT_ROOM_W:0] window_room_q    [GFT_SESSIONS],
    output logic [GFT_ROOM_W-1:0] timer_window_room[GFT_SESSIONS],
    output logic [GFT_ROOM_W-1:0] longest_template,

    output logic [GFT_SESSIONS-1:0][31:0] ack_seq,
    output logic [GFT_SESSIONS-1:0]       tcptx_sess_busy
);

  // Room in the peer window per session, saturated and registered, so the
  // arm's session index selects a flop and the 32-bit sums stay a cycle
  // ahead of it. The arm keeps one more bit, because an arm in or just after
  // the commit cycle of the order before it compares the room against two
  // messages (up to 1,024 bytes). A commit in the cycle before the arm is not
  // yet in the register; the arm adds its length itself.
  logic [GFT_ROOM_W:0] window_room[GFT_SESSIONS];

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      logic [31:0] room;
      room = tcprx_tcptx_snd_una[s] + tcprx_tcptx_snd_wnd[s] - tcptx_all_snd_nxt[s];
      if (room[31]) begin
        window_room[s] = '0;
      end else if (room > 32'((1 << (GFT_ROOM_W + 1)) - 1)) begin
        window_room[s] = '1;
      end else begin
        window_room[s] = room[GFT_ROOM_W:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        window_room_q[s] <= '0;
      end
    end else begin
      window_room_q <= window_room;
    end
  end

  // The persist timer reads the same register, which is harmless because its
  // session is swept only once every 32 cycles.
  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      timer_window_room[s] = window_room_q[s][GFT_ROOM_W] ? '1 : window_room_q[s][GFT_ROOM_W-1:0];
    end
  end

  // Longest valid template, for the persist timer
  //
  // A max tree in two registered steps: 16 to 4, then 4 to 1. The lengths
  // change only when a template is committed or invalidated, and the persist
  // timer runs on the microsecond tick, so two cycles of delay are harmless.
  localparam int unsigned LONGEST_GROUPS = GFT_TEMPLATES / 4;

  logic [GFT_ROOM_W-1:0] template_length[GFT_TEMPLATES];
  logic [GFT_ROOM_W-1:0] group_longest[LONGEST_GROUPS];
  logic [GFT_ROOM_W-1:0] group_longest_s1[LONGEST_GROUPS];
  logic [GFT_ROOM_W-1:0] longest_s1;

  function automatic logic [GFT_ROOM_W-1:0] longer(input logic [GFT_ROOM_W-1:0] a,
                                                   input logic [GFT_ROOM_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    for (int t = 0; t < GFT_TEMPLATES; t++) begin
      template_length[t] = frame_tcptx_template_info[t].valid
                         ? GFT_ROOM_W'(frame_tcptx_template_info[t].length) : '0;
    end
    for (int g = 0; g < LONGEST_GROUPS; g++) begin
      logic [GFT_ROOM_W-1:0] low;
      logic [GFT_ROOM_W-1:0] high;
      low = longer(template_length[4*g], template_length[4*g+1]);
      high = longer(template_length[4*g+2], template_length[4*g+3]);
      group_longest[g] = longer(low, high);
    end
  end

  always_comb begin
    logic [GFT_ROOM_W-1:0] low;
    logic [GFT_ROOM_W-1:0] high;
    low = longer(group_longest_s1[0], group_longest_s1[1]);
    high = longer(group_longest_s1[2], group_longest_s1[3]);
    longest_s1 = longer(low, high);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < LONGEST_GROUPS; g++) begin
        group_longest_s1[g] <= '0;
      end
      longest_template <= '0;
    end else begin
      group_longest_s1 <= group_longest;
      longest_template <= longest_s1;
    end
  end

  // Sequence number of a pure ACK. While a committed order waits for its
  // start block, snd_nxt is already past it, so the ACK carries the order's
  // own sequence number.
  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      ack_seq[s] = (held_valid && (held_session == GFT_SESSION_W'(s)))
                 ? held_seq : tcptx_all_snd_nxt[s];
    end
  end

  // Non-order frames in flight per session
  logic [1:0] frames_in_flight[GFT_SESSIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        frames_in_flight[s] <= '0;
      end
    end else begin
      for (int s = 0; s < GFT_SESSIONS; s++) begin
        logic granted;
        logic ended;
        granted = arb_tcptx_grant.valid && (arb_tcptx_grant.kind != GFT_FRAME_HOST)
               && (arb_tcptx_grant.session == GFT_SESSION_W'(s));
        ended = frame_tcptx_frame_end.valid && (frame_tcptx_frame_end.kind != GFT_FRAME_HOST)
             && (frame_tcptx_frame_end.kind != GFT_FRAME_ORDER)
             && (frame_tcptx_frame_end.session == GFT_SESSION_W'(s));
        if (granted && !ended) begin
          frames_in_flight[s] <= frames_in_flight[s] + 1'b1;
        end else if (ended && !granted) begin
          frames_in_flight[s] <= frames_in_flight[s] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      tcptx_sess_busy[s] = order_busy[s] || (frames_in_flight[s] != '0) || pool_tcptx_status.busy[s];
    end
  end

endmodule
