// Receive FIFO of one line for frames to the host. Every MAC beat is written
// into a 2 KiB RAM after a four-cycle delay line, so the parser's keep or drop
// decision for a frame, which comes up to four cycles after its last beat, is
// known by the time that beat reaches the RAM. A kept frame is committed with a
// descriptor, and anything else rolls the write pointer back to the last commit.
module gft_feed_host_rx
  import gft_pkg::*;
  import gft_feed_pkg::*;
#(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned FRAMES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Beats and decisions of this line
    input logic         macrx_host_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The error flags are folded into the parser's decision
    input gft_rx_beat_t macrx_host_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         parse_host_valid,
    input logic         parse_host_keep,

    // Committed frames, one word at a time
    output logic                 fifo_mux_valid,
    input  logic                 mux_fifo_ready,
    output gft_feed_frame_word_t fifo_mux_word,

    output logic fifo_regs_drop
);

  localparam int unsigned DELAY = 4;
  localparam int unsigned DECISIONS = 8;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = ADDR_W + 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH) + 1;

  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [7:0]  keep;
    logic [63:0] data;
  } beat_t;

  typedef struct packed {
    logic [POINTER_W-1:0] end_pointer;
    logic [7:0]           last_keep;
  } descriptor_t;

  // Delay line
  logic  [DELAY-1:0] delay_valid;
  beat_t             delay_beat  [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
    end else begin
      delay_valid <= {delay_valid[DELAY-2:0], macrx_host_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (macrx_host_valid) begin
      delay_beat[0] <= '{
          sof: macrx_host_beat.sof,
          eof: macrx_host_beat.eof,
          keep: macrx_host_beat.keep,
          data: macrx_host_beat.data
      };
    end
  end

  for (genvar stage = 1; stage < DELAY; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      if (delay_valid[stage-1]) begin
        delay_beat[stage] <= delay_beat[stage-1];
      end
    end
  end

  logic  beat_valid;
  beat_t beat;
  logic  beat_eof;

  assign beat_valid = delay_valid[DELAY-1];
  assign beat = delay_beat[DELAY-1];
  assign beat_eof = beat_valid && beat.eof;

  // Decisions waiting for their frame's last beat. A decision that comes in
  // the cycle its frame ends in the RAM is taken straight from the input.
  logic decision_empty;
  logic decision_head;
  logic decision_bypass;
  logic decision_push;
  logic decision_pop;
  logic decision_keep;

  assign decision_bypass = beat_eof && decision_empty;
  assign decision_push = parse_host_valid && !decision_bypass;
  assign decision_pop = beat_eof && !decision_empty;
  assign decision_keep = decision_empty ? parse_host_valid && parse_host_keep : decision_head;

  gft_fifo #(
      .WIDTH(1),
      .DEPTH(DECISIONS)
  ) u_decisions (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (decision_push),
      .push_data(parse_host_keep),
      /* verilator lint_off PINCONNECTEMPTY */
      // At most four frames end inside the delay line
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (decision_pop),
      .pop_data (decision_head),
      .empty    (decision_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Write side
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] commit_pointer;
  logic [POINTER_W-1:0] issue_pointer;
  logic [POINTER_W-1:0] used;
  logic                 ram_full;

  assign used = write_pointer - issue_pointer;
  assign ram_full = used[ADDR_W];

  logic        frame_accept;
  logic        frame_overflow;
  logic        accept_after;
  logic        overflow_after;
  logic        beat_write;
  logic        descriptor_full;
  logic        commit;
  logic        rollback;
  descriptor_t descriptor_in;

  // A frame is taken only if it starts after initialization
  always_comb begin
    accept_after   = frame_accept;
    overflow_after = frame_overflow;
    if (beat_valid && beat.sof) begin
      accept_after   = init_done;
      overflow_after = 1'b0;
    end
    beat_write = beat_valid && accept_after && !overflow_after && !ram_full;
    if (beat_valid && accept_after && ram_full) begin
      overflow_after = 1'b1;
    end
  end

  assign commit = beat_eof && decision_keep && accept_after && !overflow_after && !descriptor_full;
  assign rollback = beat_eof && !commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_accept   <= 1'b0;
      frame_overflow <= 1'b0;
    end else if (beat_eof) begin
      frame_accept   <= 1'b0;
      frame_overflow <= 1'b0;
    end else if (beat_valid) begin
      frame_accept   <= accept_after;
      frame_overflow <= overflow_after;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      commit_pointer <= '0;
    end else begin
      if (rollback) begin
        write_pointer <= commit_pointer;
      end else if (beat_write) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (commit) begin
        commit_pointer <= write_pointer + 1'b1;
      end
    end
  end

  // Only a frame the parser kept is a loss for the host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_regs_drop <= 1'b0;
    end else begin
      fifo_regs_drop <= beat_eof && decision_keep && accept_after && !commit;
    end
  end

  assign descriptor_in = '{end_pointer: write_pointer + 1'b1, last_keep: beat.keep};

  descriptor_t descriptor_head;
  logic        descriptor_empty;
  logic        descriptor_pop;

  gft_fifo #(
      .WIDTH($bits(descriptor_t)),
      .DEPTH(FRAMES)
  ) u_descriptors (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (commit),
      .push_data(descriptor_in),
      .full     (descriptor_full),
      .pop      (descriptor_pop),
      .pop_data (descriptor_head),
      .empty    (descriptor_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Frame RAM
  logic        issue;
  logic [63:0] ram_read_data;

  gft_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (issue),
      .rd_addr(issue_pointer[ADDR_W-1:0]),
      .rd_data(ram_read_data),
      .wr_en  (beat_write),
      .wr_addr(write_pointer[ADDR_W-1:0]),
      .wr_data(beat.data)
  );

  // Read side, one word a cycle while the output queue has room
  logic                                     issue_last;
  logic                                     inflight;
  logic                                     inflight_last;
  logic                 [              7:0] inflight_keep;
  logic                 [QUEUE_LEVEL_W-1:0] queue_level;
  logic                                     queue_empty;
  gft_feed_frame_word_t                     queue_in;

  assign issue = !descriptor_empty
      && ((queue_level + QUEUE_LEVEL_W'(inflight)) < QUEUE_LEVEL_W'(QUEUE_DEPTH));
  assign issue_last = (issue_pointer + 1'b1) == descriptor_head.end_pointer;
  assign descriptor_pop = issue && issue_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pointer <= '0;
    end else if (issue) begin
      issue_pointer <= issue_pointer + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight      <= 1'b0;
      inflight_last <= 1'b0;
      inflight_keep <= '0;
    end else begin
      inflight <= issue;
      if (issue) begin
        inflight_last <= issue_last;
        inflight_keep <= issue_last ? descriptor_head.last_keep : 8'hff;
      end
    end
  end

  assign queue_in = '{last: inflight_last, keep: inflight_keep, data: ram_read_data};

  gft_fifo #(
      .WIDTH($bits(gft_feed_frame_word_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inflight),
      .push_data(queue_in),
      /* verilator lint_off PINCONNECTEMPTY */
      // Issue keeps a slot for every read in flight
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (fifo_mux_valid && mux_fifo_ready),
      .pop_data (fifo_mux_word),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  assign fifo_mux_valid = !queue_empty;

endmodule
