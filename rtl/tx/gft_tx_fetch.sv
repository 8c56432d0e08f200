// Payload fetch: keeps up to four 32-byte lines of the frame's payload buffered, from
// the template RAM for an order or from the pool for a retransmission, and
// hands them to the block builder eight bytes at a time. Host frames take the
// slow path's words through a one-word register.
module gft_tx_fetch
  import gft_pkg::*;
  import gft_tx_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame start and stop
    input logic           frame_fetch_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // The fetch needs the kind, template, length and cells of the command
    input gft_frame_cmd_t frame_fetch_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           frame_fetch_stop,

    // Template RAM
    output logic                  fetch_template_read,
    output logic [           7:0] fetch_template_addr,
    input  logic [GFT_WORD_W-1:0] template_fetch_data,

    // Pool
    output gft_pool_read_t                  frame_pool_read,
    input  logic                            pool_frame_read_ready,
    input  logic                            pool_frame_read_valid,
    input  logic           [GFT_WORD_W-1:0] pool_frame_read_data,

    // Host frames
    input  gft_host_word_t slow_frame_host_word,
    output logic           fetch_host_read,

    // Chunks to the block builder
    output logic        fetch_build_valid,
    output logic [63:0] fetch_build_data,
    output logic        fetch_build_last,
    output logic [ 7:0] fetch_build_keep,
    output logic        fetch_build_primed,
    input  logic        build_fetch_take
);

  typedef enum logic [1:0] {
    SOURCE_NONE,
    SOURCE_TEMPLATE,
    SOURCE_POOL,
    SOURCE_HOST
  } source_e;

  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  source_e                                      source;
  logic    [GFT_TEMPLATE_W-1:0]                 template_id;
  logic    [ GFT_MSG_CELLS-1:0][GFT_CELL_W-1:0] cells;
  logic    [               3:0]                 last_line;
  logic    [               5:0]                 last_chunk;
  logic    [               4:0]                 request_line;
  logic    [               3:0]                 fill_line;
  logic    [               5:0]                 chunk;
  logic    [         SLOTS-1:0]                 slot_busy;
  logic    [         SLOTS-1:0]                 slot_valid;
  logic    [    GFT_WORD_W-1:0]                 slot_data        [SLOTS];
  logic                                         template_pending;
  logic    [               2:0]                 pool_outstanding;
  logic    [               2:0]                 pool_discard;

  // Line requests
  logic                                         request_line_ok;
  logic                                         request_ok;
  logic                                         request_template;
  logic                                         request_pool;
  logic                                         pool_taken;
  logic                                         fill;
  logic                                         pool_return;
  logic    [        SLOT_W-1:0]                 chunk_slot;
  logic                                         take;
  logic                                         free_slot;

  assign request_line_ok  = !request_line[4] && request_line[3:0] <= last_line
                            && !slot_busy[request_line[SLOT_W-1:0]];
  assign request_ok = request_line_ok && !frame_fetch_stop;
  assign request_template = source == SOURCE_TEMPLATE && request_ok;

  // A pool read is asked for from registers alone, even in the cycle of a
  // stop, which the frame control settles late in the cycle. The word of a
  // read taken then is dropped with the other reads outstanding at the stop.
  assign request_pool = source == SOURCE_POOL && request_line_ok;
  assign pool_taken = request_pool && pool_frame_read_ready;
  assign pool_return = pool_frame_read_valid && pool_discard == '0;
  assign fill = (template_pending && !frame_fetch_stop) || pool_return;

  assign fetch_template_read = request_template;
  assign fetch_template_addr = {template_id, request_line[3:0]};

  always_comb begin
    frame_pool_read            = '0;
    frame_pool_read.valid      = request_pool;
    frame_pool_read.cell_index = cells[request_line[3:2]];
    frame_pool_read.word       = request_line[1:0];
  end

  // Chunk hand-off
  assign chunk_slot = chunk[SLOT_W+1:2];
  assign take       = build_fetch_take && source != SOURCE_HOST;
  assign free_slot  = take && (chunk[1:0] == 2'd3 || chunk == last_chunk);

  // Host word register
  //
  // The slow path's word is registered before the block builder sees it.
  // Its valid and last are decoded from the descriptor FIFO and would
  // otherwise reach the start decision and the PCS in the same cycle.
  logic        host_valid;
  logic        host_loaded_last;
  logic        host_primed;
  logic [63:0] host_data;
  logic        host_last;
  logic [ 7:0] host_keep;
  logic        host_take;
  logic        host_load;

  assign host_take = build_fetch_take && source == SOURCE_HOST;

  // No read in the cycle a frame starts or stops, which may rewind the host
  // FIFO. Nothing past the last word is read either, because the next host
  // frame shows up at the port as soon as this one is released.
  assign host_load = source == SOURCE_HOST && slow_frame_host_word.valid && !host_loaded_last
                     && (!host_valid || host_take) && !frame_fetch_start && !frame_fetch_stop;
  assign fetch_host_read = host_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid       <= 1'b0;
      host_loaded_last <= 1'b0;
    end else if (frame_fetch_start || frame_fetch_stop) begin
      host_valid       <= 1'b0;
      host_loaded_last <= 1'b0;
    end else if (host_load) begin
      host_valid       <= 1'b1;
      host_loaded_last <= slow_frame_host_word.last;
    end else if (host_take) begin
      host_valid <= 1'b0;
    end
  end

  // A host frame stays primed from its first word until it starts again or
  // stops. A short frame can be in the block builder whole before a 10G load
  // comes for its start block, and the slow path offers the later words of a
  // longer one without a gap, so an empty register must not hold the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_primed <= 1'b0;
    end else if (frame_fetch_start || frame_fetch_stop) begin
      host_primed <= 1'b0;
    end else if (host_load) begin
      host_primed <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_data <= '0;
      host_last <= 1'b0;
      host_keep <= '0;
    end else if (host_load) begin
      host_data <= slow_frame_host_word.data;
      host_last <= slow_frame_host_word.last;
      host_keep <= slow_frame_host_word.keep;
    end
  end

  always_comb begin
    if (source == SOURCE_HOST) begin
      fetch_build_valid = host_valid;
      fetch_build_data  = host_data;
      fetch_build_last  = host_last;
      fetch_build_keep  = host_keep;
    end else begin
      fetch_build_valid = slot_valid[chunk_slot];
      fetch_build_data  = slot_data[chunk_slot][64*chunk[1:0]+:64];
      fetch_build_last  = chunk == last_chunk;
      fetch_build_keep  = 8'hff;
    end
  end

  // A retransmission's first payload chunk lies in block 7 or later, past
  // the four pre-blocks the FIFO holds, so its slots stay filled until the
  // start block is loaded.
  assign fetch_build_primed = source == SOURCE_HOST ? host_primed
                              : slot_valid[0] && (last_line == '0 || slot_valid[1]);

  logic [2:0] discard_after;
  logic [2:0] outstanding_after;

  assign discard_after = pool_discard - (pool_frame_read_valid && pool_discard != '0 ? 3'd1 : 3'd0);
  assign outstanding_after = pool_outstanding - (pool_return ? 3'd1 : 3'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source           <= SOURCE_NONE;
      template_id      <= '0;
      cells            <= '0;
      last_line        <= '0;
      last_chunk       <= '0;
      request_line     <= '0;
      fill_line        <= '0;
      chunk            <= '0;
      slot_busy        <= '0;
      slot_valid       <= '0;
      template_pending <= 1'b0;
      pool_outstanding <= '0;
      pool_discard     <= '0;
      for (int k = 0; k < SLOTS; k++) begin
        slot_data[k] <= '0;
      end
    end else begin
      // Outstanding pool reads of a stopped frame are dropped as they return
      if (frame_fetch_stop || frame_fetch_start) begin
        pool_discard     <= discard_after + outstanding_after + (pool_taken ? 3'd1 : 3'd0);
        pool_outstanding <= '0;
      end else begin
        pool_discard     <= discard_after;
        pool_outstanding <= outstanding_after + (pool_taken ? 3'd1 : 3'd0);
      end

      if (frame_fetch_start) begin
        unique case (frame_fetch_cmd.kind)
          GFT_FRAME_ORDER:   source <= SOURCE_TEMPLATE;
          GFT_FRAME_RETRANS: source <= SOURCE_POOL;
          GFT_FRAME_HOST:    source <= SOURCE_HOST;
          default:           source <= SOURCE_NONE;
        endcase
        template_id      <= frame_fetch_cmd.template_id;
        cells            <= frame_fetch_cmd.cells;
        last_line        <= 4'((frame_fetch_cmd.length - 10'd1) >> 5);
        last_chunk       <= 6'((frame_fetch_cmd.length - 10'd1) >> 3);
        request_line     <= '0;
        fill_line        <= '0;
        chunk            <= '0;
        slot_busy        <= '0;
        slot_valid       <= '0;
        template_pending <= 1'b0;
      end else if (frame_fetch_stop) begin
        source           <= SOURCE_NONE;
        slot_busy        <= '0;
        slot_valid       <= '0;
        template_pending <= 1'b0;
      end else begin
        template_pending <= request_template;
        if (request_template || pool_taken) begin
          request_line                        <= request_line + 5'd1;
          slot_busy[request_line[SLOT_W-1:0]] <= 1'b1;
        end
        if (fill) begin
          slot_valid[fill_line[SLOT_W-1:0]] <= 1'b1;
          slot_data[fill_line[SLOT_W-1:0]]  <= source == SOURCE_POOL ? pool_frame_read_data
                                                                     : template_fetch_data;
          fill_line <= fill_line + 4'd1;
        end
        if (take) begin
          chunk <= chunk + 6'd1;
        end
        if (free_slot) begin
          slot_busy[chunk_slot]  <= 1'b0;
          slot_valid[chunk_slot] <= 1'b0;
        end
      end
    end
  end

endmodule
