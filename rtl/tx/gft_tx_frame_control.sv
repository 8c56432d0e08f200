// Frame control: picks the frame that starts next, holds the pre-block FIFO
// between the block builder and the MAC, merges the late and compensation
// bytes into the FIFO head and decides whether it becomes an error block, and
// reports frame ends. An order on an idle line has its start block shown
// through a bypass beside the head in the cycle its command arrives.
module gft_tx_frame_control
  import gft_pkg::*;
  import gft_tx_frame_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         gbx_frame_load,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the two fault bits matter here
    input gft_link_t                    pcsrx_frame_link,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [GFT_SESSIONS-1:0] sess_frame_ts,
    input logic      [GFT_SESSIONS-1:0] sess_frame_vlan,

    // Commands and order decisions
    input  logic             arb_frame_cmd_valid,
    input  gft_frame_cmd_t   arb_frame_cmd,
    output logic             frame_arb_ready,
    input  gft_order_event_t tcptx_frame_commit,
    input  gft_order_event_t tcptx_frame_abort,
    output gft_order_event_t frame_tcptx_late_miss,
    output gft_order_event_t frame_tcptx_no_commit,
    output gft_order_event_t frame_tcptx_order_start,
    output gft_frame_end_t   frame_all_frame_end,

    // MAC
    output logic                frame_mactx_valid,
    output gft_preblock_t       frame_mactx_preblock,
    output logic                frame_mactx_start,
    output logic                frame_mactx_start_lane4,
    input  logic                mactx_frame_pop,
    input  logic          [1:0] mactx_frame_start_ok,
    input  logic                mactx_frame_end,

    // Host frames and events
    output gft_host_read_t frame_slow_host_read,
    output gft_events_t    frame_regs_events,

    // Templates
    input  gft_template_desc_t                     template_all_desc    [GFT_TEMPLATES],
    output logic               [GFT_TEMPLATES-1:0] frame_template_in_use,

    // Headers
    output logic        build_header_start,
    input  logic [31:0] header_frame_ack,
    input  logic [31:0] header_frame_right_edge,
    input  logic [63:0] header_frame_first,

    // Late fields
    output logic                                           frame_late_accept,
    output gft_template_desc_t                             frame_late_desc,
    output logic                                           frame_late_ts,
    output logic                                           frame_late_vlan,
    input  logic               [GFT_LATE_FIELDS-1:0][63:0] late_merge_value   [2],
    input  logic               [               15:0]       late_merge_comp    [2],
    input  logic               [GFT_LATE_FIELDS-1:0]       late_merge_received[2],
    input  logic                                           late_regs_duplicate,

    // Payload fetch and block builder
    output logic                     frame_build_start,
    output gft_frame_cmd_t           frame_build_cmd,
    output logic                     frame_build_lane4,
    output logic                     frame_build_host_lane4,
    output logic                     frame_build_stop,
    output gft_template_desc_t       frame_block_desc,
    output logic               [2:0] frame_block_room,
    input  logic                     fetch_build_primed,
    input  logic                     fetch_host_read,
    input  logic                     block_frame_push,
    input  entry_t                   block_frame_entry,
    input  logic                     block_frame_push_second,
    input  entry_t                   block_frame_entry_second,

    // Pool copy
    output logic             frame_copy_start,
    output logic             frame_copy_valid,
    output logic [BLK_W-1:0] frame_copy_index,
    output logic [     63:0] frame_copy_data,
    output logic             frame_copy_flush
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);
  localparam int unsigned REPORT_DEPTH = 2;

  typedef struct packed {
    logic           valid;
    gft_frame_cmd_t cmd;
    logic           committed;
    logic           aborted;
  } slot_t;

  typedef enum logic [1:0] {
    FROM_COMMAND,
    FROM_ORDER,
    FROM_OTHER
  } source_e;

  logic fault;

  assign fault = pcsrx_frame_link.local_fault || pcsrx_frame_link.remote_fault;

  // Slots
  slot_t          pending_order;
  logic           pending_other_valid;
  gft_frame_cmd_t pending_other;
  slot_t          current;
  logic           current_lane4;
  logic           current_lane_open;
  logic           current_started;
  logic           current_errored;
  logic           current_muted;
  logic           current_reported;
  logic           current_popped_all;
  logic           current_overflow;
  logic           next_lane4;

  // Order decisions
  function automatic logic decides(input slot_t slot, input gft_order_event_t decision);
    return slot.valid && slot.cmd.kind == GFT_FRAME_ORDER && !slot.committed && !slot.aborted
           && decision.valid && decision.bank == slot.cmd.bank;
  endfunction

  logic current_commit_hit;
  logic current_abort_hit;
  logic order_commit_hit;
  logic order_abort_hit;
  logic current_is_order;
  logic current_committed_now;
  logic current_aborted_now;

  assign current_commit_hit    = decides(current, tcptx_frame_commit);
  assign current_abort_hit     = decides(current, tcptx_frame_abort);
  assign order_commit_hit      = decides(pending_order, tcptx_frame_commit);
  assign order_abort_hit       = decides(pending_order, tcptx_frame_abort);
  assign current_is_order      = current.cmd.kind == GFT_FRAME_ORDER;
  assign current_committed_now = current.committed || current_commit_hit;
  assign current_aborted_now   = current.aborted || current_abort_hit;

  // Pre-block FIFO state. The FIFO shifts on a pop, so the head is read
  // straight from a register on the way to the MAC.
  entry_t            fifo       [FIFO_DEPTH];
  logic   [FIFO_W:0] fifo_count;
  entry_t            head;
  logic              fifo_empty;

  assign head       = fifo[0];
  assign fifo_empty = fifo_count == '0;

  // Start block acceptance
  function automatic logic lane_ok(input logic lane4, input logic [1:0] start_ok);
    return lane4 ? start_ok[1] : start_ok[0];
  endfunction

  // A host frame is primed two cycles after its start at the earliest, and the
  // gap may allow lane 0 by then. So its lane stays open, following the gap,
  // until the block builder takes the first host word.
  logic live_lane4;
  logic current_lane4_now;

  assign live_lane4 = mactx_frame_start_ok[0] ? 1'b0 : next_lane4;
  assign current_lane4_now = current_lane_open ? live_lane4 : current_lane4;

  logic current_primed;
  logic current_sof_ok;
  logic current_sof_ready;
  logic current_sof_loading;

  assign current_primed = current.cmd.kind == GFT_FRAME_ORDER || current.cmd.kind == GFT_FRAME_ACK
                          || fetch_build_primed;
  // An unbounded non-order frame does not start while an order waits
  assign current_sof_ok = !fault && lane_ok(
      current_lane4_now, mactx_frame_start_ok
  ) && current_primed && !(current_is_order && current_aborted_now) &&
      !(!current_is_order && !current.cmd.bounded && pending_order.valid);
  assign current_sof_ready = !fifo_empty && head.block.sof && current_sof_ok;
  assign current_sof_loading = gbx_frame_load && current_sof_ready;

  // Start selection
  logic           command_in;
  logic           command_order;
  logic           yield_current;
  logic           yield_other;
  source_e        source;
  gft_frame_cmd_t start_cmd;
  logic           start_now;
  logic           start_shown;
  logic           start_lane4;
  logic           start_committed;

  assign command_in = arb_frame_cmd_valid;
  assign command_order = arb_frame_cmd.kind == GFT_FRAME_ORDER;

  // The new frame's data is picked from registered state alone, so the late
  // command valid only enables the start. A granted non-order frame that has
  // not started yields to an order arriving now or already waiting. An
  // unstarted order dropped now leaves this cycle's start to an order command
  // arriving with the drop, unless a frame past its bound waits.
  logic yieldable_base;
  logic yieldable;
  logic drop_current;
  logic replaceable;
  logic replace_current;
  logic start_on_yield;

  assign yieldable_base = current.valid && !current_is_order && !current_started
                          && !current.cmd.bounded;
  assign yieldable = yieldable_base && !current_sof_loading;
  assign drop_current = current.valid && current_is_order && !current_started && current_abort_hit;
  assign replaceable = drop_current && !pending_order.valid
                       && !(pending_other_valid && pending_other.bounded);
  assign yield_other = command_in && command_order && current.valid && pending_other_valid
                       && !pending_other.bounded;

  always_comb begin
    source    = FROM_COMMAND;
    start_now = 1'b0;
    if (!current.valid) begin
      if (pending_other_valid && pending_other.bounded) begin
        source    = FROM_OTHER;
        start_now = 1'b1;
      end else if (pending_order.valid) begin
        source    = FROM_ORDER;
        start_now = !order_abort_hit;
      end else if (pending_other_valid) begin
        source    = FROM_OTHER;
        start_now = 1'b1;
      end else begin
        start_now = command_in;
      end
    end else begin
      if (pending_order.valid) begin
        source    = FROM_ORDER;
        start_now = yieldable && !order_abort_hit;
      end else begin
        start_now = (yieldable || replaceable) && command_in && command_order;
      end
    end
  end

  assign yield_current   = yieldable && start_now;
  assign replace_current = (yieldable || replaceable) && start_now;

  // The MAC and the PCS act only on a gearbox load, so the start bypass is
  // shown as if the load were there. This keeps the late load off the path
  // through the MAC into the PCS register.
  always_comb begin
    start_on_yield = pending_order.valid ? !order_abort_hit : command_in && command_order;
    if (!current.valid) begin
      start_shown = start_now;
    end else begin
      start_shown = ((yieldable_base && !current_sof_ready) || replaceable) && start_on_yield;
    end
  end

  always_comb begin
    unique case (source)
      FROM_ORDER: start_cmd = pending_order.cmd;
      FROM_OTHER: start_cmd = pending_other;
      default:    start_cmd = arb_frame_cmd;
    endcase
    start_committed = source == FROM_ORDER && (pending_order.committed || order_commit_hit);
    if (start_cmd.kind == GFT_FRAME_ORDER) begin
      start_lane4 = start_cmd.start_lane4;
    end else begin
      start_lane4 = live_lane4;
    end
  end

  // Merge and decisions on the FIFO head. The start bypass goes to the MAC
  // beside the head, and the head is never loadable while it is shown.
  logic        order_on_wire;
  logic        head_late_miss;
  logic        head_no_commit;
  logic        head_error;
  logic        head_valid;
  logic        tail_error;
  logic        start_valid;
  logic [63:0] merged;

  assign order_on_wire = current.valid && current_is_order && current_started && !current_muted;

  // The block after a header frame's start block comes from the block builder
  // without its header bytes. The header register holds them from the cycle
  // after the start until the next start, and a start never leaves an older
  // frame's block in the FIFO, so they are put in here at the head.
  logic        head_first;
  logic [63:0] head_data;

  assign head_first = head.index == BLK_W'(1) && current.cmd.kind != GFT_FRAME_HOST;

  always_comb begin
    head_data = head.block.data;
    if (head_first) begin
      head_data = head.block.data
                  | (head.block.start_lane4 ? {header_frame_first[31:0], 32'h0} : header_frame_first);
    end
  end

  always_comb begin
    logic [GFT_LATE_FIELDS-1:0][63:0] values;
    logic [               15:0]       comp;
    logic                             bank;
    bank   = current.cmd.bank;
    values = late_merge_value[bank];
    comp   = late_merge_comp[bank];
    for (int j = 0; j < LANES; j++) begin
      if (head.late_lane[j]) begin
        merged[8*j+:8] = values[head.late_field[j]][8*j+:8];
      end else if (head.comp_lane[j]) begin
        merged[8*j+:8] = j % 2 == 0 ? comp[15:8] : comp[7:0];
      end else begin
        merged[8*j+:8] = head_data[8*j+:8];
      end
    end
  end

  // The compensation block is marked due for every field, so a word still
  // missing there cuts the frame even when its own field lies further on.
  always_comb begin
    logic miss;
    miss = |(head.late_hit & ~late_merge_received[current.cmd.bank]);
    head_late_miss = !fifo_empty && order_on_wire && !current_aborted_now && miss;
    head_no_commit = !fifo_empty && order_on_wire && !current_aborted_now && !miss && head.term
                     && !current_committed_now;
    head_error     = (!fifo_empty && order_on_wire && current_aborted_now) || head_late_miss
                     || head_no_commit;
    tail_error     = fifo_empty && current_overflow && order_on_wire
                     && (current_aborted_now || !current_committed_now);
    head_valid = fifo_empty ? tail_error : !head.block.sof || current_sof_ok;

    // A waiting non-order frame shows its start block from the FIFO a cycle
    // later, so an order arriving in this cycle can still take the line.
    start_valid = !fault && lane_ok(start_lane4, mactx_frame_start_ok) && source != FROM_OTHER &&
        (start_cmd.kind == GFT_FRAME_ORDER || start_cmd.kind == GFT_FRAME_ACK);

  end

  assign frame_mactx_start = start_shown && start_valid;
  assign frame_mactx_start_lane4 = start_lane4;

  always_comb begin
    if (fifo_empty) begin
      frame_mactx_preblock       = '0;
      frame_mactx_preblock.error = 1'b1;
    end else begin
      frame_mactx_preblock       = head.block;
      frame_mactx_preblock.data  = merged;
      frame_mactx_preblock.error = head_error;
      frame_mactx_preblock.mute  = current_muted;
      if (head.block.sof && current.cmd.kind == GFT_FRAME_HOST) begin
        frame_mactx_preblock.start_lane4 = current_lane4_now;
        frame_mactx_preblock.data        = start_preamble(current_lane4_now);
      end
    end
    frame_mactx_valid = head_valid;
  end

  // Load outcomes
  logic popped;
  logic popped_head;
  logic popped_sof;
  logic popped_error;
  logic popped_eof;
  logic tail_load;
  logic end_now;
  logic end_expected;
  logic end_unexpected;
  logic end_errored;

  assign popped_head = mactx_frame_pop && !start_now && !fifo_empty;
  assign popped = popped_head || (mactx_frame_pop && start_now);
  assign popped_sof = (mactx_frame_pop && start_now) || (popped_head && head.block.sof);
  assign popped_error = popped_head && head_error;
  assign popped_eof = popped_head && !head_error && head.block.eof;
  assign tail_load = gbx_frame_load && current_overflow && fifo_empty && !start_now;
  assign end_now = mactx_frame_end && current.valid && current_started && !current_reported;
  assign end_expected = popped_error || (popped_eof && head.term) || tail_load;
  assign end_unexpected = end_now && !end_expected;
  assign end_errored    = current_errored || popped_error || (tail_load && tail_error) || fault
                          || current_muted || end_unexpected;

  // Frame ends and drops
  logic stop_current;
  logic clear_fifo;
  logic run_muted;
  logic finishing;

  assign run_muted    = end_unexpected && current_is_order && current_committed_now;
  assign stop_current = drop_current || popped_error || (end_unexpected && !run_muted);
  assign clear_fifo   = stop_current && !start_now;

  always_comb begin
    logic popped_all_next;
    logic reported_next;
    logic started_next;
    logic overflow_next;
    popped_all_next = current_popped_all || popped_error || popped_eof || stop_current;
    reported_next = current_reported || end_now;
    started_next = current_started || popped_sof;
    overflow_next   = (current_overflow && !tail_load)
                      || (popped_eof && head.overflow && !current_muted);
    finishing = popped_all_next && (reported_next || !started_next) && !overflow_next;
  end

  // Flushed-frame reports wait behind a frame end in the same cycle
  gft_frame_end_t       report_queue [REPORT_DEPTH];
  logic           [1:0] report_count;
  gft_frame_end_t       flush_report;
  logic                 flush_valid;

  always_comb begin
    flush_report         = '0;
    flush_report.valid   = 1'b1;
    flush_report.flushed = 1'b1;
    flush_valid          = 1'b0;
    if (yield_current) begin
      flush_valid          = 1'b1;
      flush_report.kind    = current.cmd.kind;
      flush_report.session = current.cmd.session;
    end else if (yield_other) begin
      flush_valid          = 1'b1;
      flush_report.kind    = pending_other.kind;
      flush_report.session = pending_other.session;
    end else if (drop_current) begin
      flush_valid          = 1'b1;
      flush_report.kind    = current.cmd.kind;
      flush_report.session = current.cmd.session;
    end else if (order_abort_hit) begin
      flush_valid          = 1'b1;
      flush_report.kind    = pending_order.cmd.kind;
      flush_report.session = pending_order.cmd.session;
    end
  end

  always_comb begin
    frame_all_frame_end = '0;
    if (end_now) begin
      frame_all_frame_end.valid      = 1'b1;
      frame_all_frame_end.kind       = current.cmd.kind;
      frame_all_frame_end.session    = current.cmd.session;
      frame_all_frame_end.errored    = end_errored;
      frame_all_frame_end.committed  = current_is_order && current_committed_now;
      frame_all_frame_end.first_cell = current.cmd.cells[0];
      frame_all_frame_end.ack        = header_frame_ack;
      frame_all_frame_end.right_edge = header_frame_right_edge;
    end else if (report_count != '0) begin
      frame_all_frame_end = report_queue[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_count <= '0;
      for (int r = 0; r < REPORT_DEPTH; r++) begin
        report_queue[r] <= '0;
      end
    end else begin
      logic [1:0] count;
      count = report_count;
      if (!end_now && count != '0) begin
        report_queue[0] <= report_queue[1];
        count = count - 2'd1;
      end
      if (flush_valid) begin
        report_queue[count[0]] <= flush_report;
        count = count + 2'd1;
      end
      report_count <= count;
    end
  end

  // Late deadline and missing commit
  always_comb begin
    frame_tcptx_late_miss = '0;
    frame_tcptx_no_commit = '0;
    frame_tcptx_late_miss.bank = current.cmd.bank;
    frame_tcptx_no_commit.bank = current.cmd.bank;
    frame_tcptx_late_miss.valid = gbx_frame_load && head_late_miss;
    frame_tcptx_no_commit.valid = gbx_frame_load
                                  && (head_no_commit || (tail_error && !current_aborted_now));
  end

  // Order start block loaded
  always_comb begin
    frame_tcptx_order_start = '0;
    if (mactx_frame_pop && start_now) begin
      frame_tcptx_order_start.valid = start_cmd.kind == GFT_FRAME_ORDER;
      frame_tcptx_order_start.bank  = start_cmd.bank;
    end else if (popped_head && head.block.sof) begin
      frame_tcptx_order_start.valid = current_is_order;
      frame_tcptx_order_start.bank  = current.cmd.bank;
    end
  end

  // Slot and frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_order       <= '0;
      pending_other_valid <= 1'b0;
      pending_other       <= '0;
      current             <= '0;
      current_lane4       <= 1'b0;
      current_lane_open   <= 1'b0;
      current_started     <= 1'b0;
      current_errored     <= 1'b0;
      current_muted       <= 1'b0;
      current_reported    <= 1'b0;
      current_popped_all  <= 1'b0;
      current_overflow    <= 1'b0;
      next_lane4          <= 1'b0;
    end else begin
      // Waiting order
      if ((start_now && source == FROM_ORDER) || order_abort_hit) begin
        pending_order.valid <= 1'b0;
      end else begin
        pending_order.committed <= pending_order.committed || order_commit_hit;
      end
      if (command_in && command_order && !(start_now && source == FROM_COMMAND)) begin
        pending_order.valid     <= 1'b1;
        pending_order.cmd       <= arb_frame_cmd;
        pending_order.committed <= 1'b0;
        pending_order.aborted   <= 1'b0;
      end

      // Waiting non-order frame
      if ((start_now && source == FROM_OTHER) || yield_other) begin
        pending_other_valid <= 1'b0;
      end
      if (command_in && !command_order && !(start_now && source == FROM_COMMAND)) begin
        pending_other_valid <= 1'b1;
        pending_other       <= arb_frame_cmd;
      end

      // Frame being built or on the wire
      if (start_now) begin
        current.valid      <= 1'b1;
        current.cmd        <= start_cmd;
        current.committed  <= start_committed;
        current.aborted    <= 1'b0;
        current_lane4      <= start_lane4;
        current_lane_open  <= start_cmd.kind == GFT_FRAME_HOST;
        current_started    <= popped_sof;
        current_errored    <= 1'b0;
        current_muted      <= 1'b0;
        current_reported   <= 1'b0;
        current_popped_all <= 1'b0;
        current_overflow   <= 1'b0;
      end else if (current.valid) begin
        current.committed <= current_committed_now;
        current.aborted   <= current_aborted_now;
        if (popped_sof) begin
          current_started <= 1'b1;
        end
        if (current_lane_open) begin
          current_lane4     <= live_lane4;
          current_lane_open <= !block_frame_push && !stop_current;
        end
        if (popped_error || (tail_load && tail_error) || end_unexpected) begin
          current_errored <= 1'b1;
        end
        if (run_muted) begin
          current_muted <= 1'b1;
        end
        if (end_now) begin
          current_reported <= 1'b1;
        end
        if (popped_error || popped_eof || stop_current) begin
          current_popped_all <= 1'b1;
        end
        if (tail_load) begin
          current_overflow <= 1'b0;
        end else if (popped_eof && head.overflow && !current_muted) begin
          current_overflow <= 1'b1;
        end
        if (finishing) begin
          current.valid <= 1'b0;
        end
      end

      // Earliest lane after this frame's terminate
      if (popped_eof) begin
        next_lane4 <= head.block.last_lane <= 3'd3;
      end else if (popped_error) begin
        next_lane4 <= 1'b1;
      end
    end
  end

  // Pre-block FIFO
  entry_t fifo_shifted[FIFO_DEPTH];

  always_comb begin
    for (int e = 0; e < FIFO_DEPTH - 1; e++) begin
      fifo_shifted[e] = fifo[e+1];
    end
    fifo_shifted[FIFO_DEPTH-1] = fifo[FIFO_DEPTH-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count <= '0;
      for (int e = 0; e < FIFO_DEPTH; e++) begin
        fifo[e] <= '0;
      end
    end else begin
      logic [FIFO_W:0] base_count;
      base_count = replace_current ? '0 : fifo_count;

      // Entry e takes the held or pushed block that the pop moves into it
      for (int e = 0; e < FIFO_DEPTH; e++) begin
        logic [FIFO_W+1:0] source_index;
        source_index = (FIFO_W + 2)'(e) + (FIFO_W + 2)'(popped);
        if (source_index < (FIFO_W + 2)'(base_count)) begin
          if (popped) begin
            fifo[e] <= fifo_shifted[e];
          end
        end else if (source_index == (FIFO_W + 2)'(base_count)) begin
          if (block_frame_push) begin
            fifo[e] <= block_frame_entry;
          end
        end else if (source_index == (FIFO_W + 2)'(base_count) + 1'b1) begin
          if (block_frame_push_second) begin
            fifo[e] <= block_frame_entry_second;
          end
        end
      end

      if (clear_fifo) begin
        fifo_count <= '0;
      end else begin
        fifo_count <= base_count + (FIFO_W + 1)'(block_frame_push) + (FIFO_W + 1)'(block_frame_push_second)
                      - (FIFO_W + 1)'(popped);
      end
    end
  end

  // Templates in use by accepted orders
  always_comb begin
    frame_template_in_use = '0;
    if (current.valid && current_is_order) begin
      frame_template_in_use[current.cmd.template_id] = 1'b1;
    end
    if (pending_order.valid) begin
      frame_template_in_use[pending_order.cmd.template_id] = 1'b1;
    end
    if (command_in && command_order) begin
      frame_template_in_use[arb_frame_cmd.template_id] = 1'b1;
    end
  end

  // Ready for a non-order command, low in reset
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign frame_arb_ready = out_of_reset && !pending_other_valid
                           && !(current.valid && !current_is_order && !current_started);

  // Host frame reads
  logic host_flush;
  logic host_sent;

  assign host_flush = (yield_current && current.cmd.kind == GFT_FRAME_HOST)
                      || (yield_other && pending_other.kind == GFT_FRAME_HOST)
                      || (end_now && end_errored && current.cmd.kind == GFT_FRAME_HOST);
  assign host_sent = end_now && !end_errored && current.cmd.kind == GFT_FRAME_HOST;

  always_comb begin
    frame_slow_host_read               = '0;
    frame_slow_host_read.read          = fetch_host_read;
    frame_slow_host_read.rewind        = host_flush;
    frame_slow_host_read.release_frame = host_sent;
  end

  // Events
  always_comb begin
    frame_regs_events                = '0;
    frame_regs_events.late_duplicate = late_regs_duplicate;
  end


  // Build start and stop
  assign build_header_start = start_now && start_cmd.kind != GFT_FRAME_HOST;
  assign frame_build_start = start_now;
  assign frame_build_cmd = start_cmd;
  assign frame_build_lane4 = start_lane4;
  assign frame_build_host_lane4 = live_lane4;
  assign frame_build_stop = stop_current;
  assign frame_block_desc = template_all_desc[start_cmd.template_id];
  assign frame_block_room = 3'(FIFO_DEPTH) - 3'(fifo_count);

  // Accepted order for the late banks
  assign frame_late_accept = command_in && command_order;
  assign frame_late_desc = template_all_desc[arb_frame_cmd.template_id];
  assign frame_late_ts = sess_frame_ts[arb_frame_cmd.session];
  assign frame_late_vlan = sess_frame_vlan[arb_frame_cmd.session];

  // Pool copy of loaded orders
  assign frame_copy_start = start_now && start_cmd.kind == GFT_FRAME_ORDER;
  assign frame_copy_valid = popped_head && !head.block.sof && current.valid && current_is_order
                            && !head_error;
  assign frame_copy_index = head.index;
  assign frame_copy_data = merged;
  assign frame_copy_flush = current.valid && current_is_order
                            && (current_abort_hit || popped_error || frame_tcptx_no_commit.valid
                                || frame_tcptx_late_miss.valid || (end_unexpected && !run_muted));

endmodule
