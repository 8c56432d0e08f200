// Store-and-forward FIFO of one line for host frames to send. A frame is
// written into a 2 KiB RAM and becomes visible to the line's transmitter only
// when its last word is in, and an oversize or empty frame rolls the write
// pointer back instead. Committed frames are read ahead into a short queue, so
// a frame once offered continues without a bubble.
module gft_feed_host_tx
  import gft_feed_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned FRAMES = 32,
    parameter int unsigned FRAME_BYTES_MAX = 1518
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Words of this line's frames from the host
    input  logic        host_fifo_valid,
    output logic        fifo_host_ready,
    input  logic [63:0] host_fifo_data,
    input  logic [ 7:0] host_fifo_keep,
    input  logic        host_fifo_last,

    // Complete frames to the transmitter
    output logic                 host_tx_valid,
    output gft_feed_frame_word_t host_tx_word,
    input  logic                 tx_host_ready,

    output logic fifo_regs_drop
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = ADDR_W + 1;
  localparam int unsigned BYTES_W = $clog2(FRAME_BYTES_MAX + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH) + 1;

  typedef struct packed {
    logic [POINTER_W-1:0] end_pointer;
    logic [7:0]           last_keep;
  } descriptor_t;

  function automatic logic [3:0] keep_bytes(input logic [7:0] keep);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < 8; lane++) begin
      count = count + 4'(keep[lane]);
    end
    return count;
  endfunction

  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] commit_pointer;
  logic [POINTER_W-1:0] issue_pointer;
  logic [POINTER_W-1:0] used;
  logic                 ram_full;

  assign used = write_pointer - issue_pointer;
  assign ram_full = used[ADDR_W];

  // Frame being stored
  logic                      discard;
  logic                      frame_empty;
  logic        [BYTES_W-1:0] frame_room;
  logic        [        3:0] keep_count;
  logic                      beat;
  logic                      beat_empty;
  logic                      oversize;
  logic                      beat_write;
  logic                      frame_end;
  logic                      frame_drop;
  logic                      descriptor_full;
  logic                      commit;
  descriptor_t               descriptor_in;

  // An oversize frame is discarded to its end without holding off the host
  assign fifo_host_ready = init_done && (discard || (!ram_full && !descriptor_full));
  assign beat = host_fifo_valid && fifo_host_ready;
  assign keep_count = keep_bytes(host_fifo_keep);
  assign beat_empty = host_fifo_keep == '0;

  // A word holds at most 8 bytes, so only the last 8 bytes of room need a compare
  assign oversize = (frame_room < BYTES_W'(8)) && (keep_count > frame_room[3:0]);
  assign beat_write = beat && !discard && !oversize && !beat_empty;
  assign frame_end = beat && !discard && host_fifo_last;
  assign frame_drop = beat && !discard && (oversize || (host_fifo_last && frame_empty && beat_empty));
  assign commit = frame_end && !frame_drop;

  // A last word with no bytes ends the frame at the word before it
  assign descriptor_in = '{
          end_pointer: beat_empty ? write_pointer : write_pointer + 1'b1,
          last_keep: beat_empty ? 8'hff : host_fifo_keep
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (beat) begin
      discard <= discard ? !host_fifo_last : (oversize && !host_fifo_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_empty <= 1'b1;
      frame_room  <= BYTES_W'(FRAME_BYTES_MAX);
    end else if (beat) begin
      if (discard || frame_drop || host_fifo_last) begin
        frame_empty <= 1'b1;
        frame_room  <= BYTES_W'(FRAME_BYTES_MAX);
      end else begin
        frame_empty <= frame_empty && beat_empty;
        frame_room  <= frame_room - BYTES_W'(keep_count);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      commit_pointer <= '0;
    end else begin
      if (frame_drop) begin
        write_pointer <= commit_pointer;
      end else if (beat_write) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (commit) begin
        commit_pointer <= descriptor_in.end_pointer;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_regs_drop <= 1'b0;
    end else begin
      fifo_regs_drop <= beat && !discard && oversize;
    end
  end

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
      .wr_data(host_fifo_data)
  );

  // Read ahead, one word a cycle while the queue has room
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
      .pop      (host_tx_valid && tx_host_ready),
      .pop_data (host_tx_word),
      .empty    (queue_empty),
      .level    (queue_level)
  );

  assign host_tx_valid = !queue_empty;

endmodule
