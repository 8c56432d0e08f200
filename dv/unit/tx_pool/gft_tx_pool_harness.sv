// Flat ports around a 512-cell and an 8-cell pool; use_small selects which one
// sees the strobes and drives the outputs.
module gft_tx_pool_harness
  import gft_pkg::*;
  import gft_txc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic use_small,

    input logic                       op_valid,
    input logic [                2:0] op_cmd,
    input logic [  GFT_SESSION_W-1:0] op_session,
    input logic [GFT_SESSIONS*32-1:0] snd_una_flat,

    input logic                                reserve_valid,
    input logic [           GFT_SESSION_W-1:0] reserve_session,
    input logic [             TXC_COUNT_W-1:0] reserve_count,
    input logic                                release_valid,
    input logic                                commit_valid,
    input logic [           GFT_SESSION_W-1:0] commit_session,
    input logic [                        31:0] commit_seq,
    input logic [           GFT_MSG_LEN_W-1:0] commit_length,
    input logic [                        15:0] commit_payload_sum,
    input logic                                commit_lane4,
    input logic [GFT_MSG_CELLS*GFT_CELL_W-1:0] commit_cells,

    output logic                                ready,
    output logic [          GFT_GENERATION_W-1:0] generation,
    output logic [             TXC_AVAIL_W-1:0] avail,
    output logic [             TXC_AVAIL_W-1:0] ready_cells,
    output logic [GFT_MSG_CELLS*GFT_CELL_W-1:0] prefetch,
    output logic [            GFT_SESSIONS-1:0] busy,
    output logic [GFT_SESSIONS*GFT_QUOTA_W-1:0] cells_flat,
    output logic [                GFT_CELL_W:0] free_count,

    input  logic                                lookup_valid,
    input  logic [           GFT_SESSION_W-1:0] lookup_session,
    input  logic                                lookup_lock,
    input  logic                                lookup_reissue,
    input  logic                                lookup_cut,
    output logic                                answer_valid,
    output logic                                answer_present,
    output logic                                answer_hold,
    output logic [                        31:0] answer_seq,
    output logic [           GFT_MSG_LEN_W-1:0] answer_length,
    output logic [                        15:0] answer_payload_sum,
    output logic                                answer_lane4,
    output logic [GFT_MSG_CELLS*GFT_CELL_W-1:0] answer_cells,

    input  logic                  write_valid,
    input  logic [GFT_GENERATION_W-1:0] write_generation,
    input  logic [GFT_CELL_W-1:0] write_cell,
    input  logic [           1:0] write_word,
    input  logic                  write_last,
    input  logic [GFT_WORD_W-1:0] write_data,
    input  logic                  read_valid,
    input  logic [GFT_CELL_W-1:0] read_cell,
    input  logic [           1:0] read_word,
    output logic                  read_ready,
    output logic                  read_data_valid,
    output logic [GFT_WORD_W-1:0] read_data,

    input logic                     end_valid,
    input logic [              1:0] end_kind,
    input logic [GFT_SESSION_W-1:0] end_session,
    input logic                     end_flushed,
    input logic                     end_errored,
    input logic                     end_committed,
    input logic [   GFT_CELL_W-1:0] end_first_cell
);

  gft_session_op_t        op;
  logic            [31:0] snd_una   [GFT_SESSIONS];
  tcptx_pool_t            request;
  arb_pool_t              lookup;
  gft_pool_write_t        write;
  gft_pool_read_t         read;
  gft_frame_end_t         frame_end;

  always_comb begin
    op = '0;
    op.valid = op_valid;
    op.cmd = gft_session_cmd_e'(op_cmd);
    op.session = op_session;
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      snd_una[s] = snd_una_flat[32*s+:32];
    end
    request = '0;
    request.reserve_valid = reserve_valid;
    request.reserve_session = reserve_session;
    request.reserve_count = reserve_count;
    request.release_valid = release_valid;
    request.commit.valid = commit_valid;
    request.commit.session = commit_session;
    request.commit.seq = commit_seq;
    request.commit.length = commit_length;
    request.commit.payload_sum = commit_payload_sum;
    request.commit.start_lane4 = commit_lane4;
    request.commit.cells = commit_cells;
    lookup = '0;
    lookup.valid = lookup_valid;
    lookup.session = lookup_session;
    lookup.lock = lookup_lock;
    lookup.reissue = lookup_reissue;
    lookup.cut = lookup_cut;
    write = '0;
    write.valid = write_valid;
    write.generation = write_generation;
    write.cell_index = write_cell;
    write.word = write_word;
    write.last = write_last;
    write.data = write_data;
    read = '0;
    read.valid = read_valid;
    read.cell_index = read_cell;
    read.word = read_word;
    frame_end = '0;
    frame_end.valid = end_valid;
    frame_end.kind = gft_frame_kind_e'(end_kind);
    frame_end.session = end_session;
    frame_end.flushed = end_flushed;
    frame_end.errored = end_errored;
    frame_end.committed = end_committed;
    frame_end.first_cell = end_first_cell;
  end

  // Strobes reach only the selected pool
  gft_session_op_t op_large;
  gft_session_op_t op_small;
  tcptx_pool_t     request_large;
  tcptx_pool_t     request_small;
  arb_pool_t       lookup_large;
  arb_pool_t       lookup_small;
  gft_pool_write_t write_large;
  gft_pool_write_t write_small;
  gft_pool_read_t  read_large;
  gft_pool_read_t  read_small;
  gft_frame_end_t  end_large;
  gft_frame_end_t  end_small;

  assign op_large = use_small ? '0 : op;
  assign op_small = use_small ? op : '0;
  assign request_large = use_small ? '0 : request;
  assign request_small = use_small ? request : '0;
  assign lookup_large = use_small ? '0 : lookup;
  assign lookup_small = use_small ? lookup : '0;
  assign write_large = use_small ? '0 : write;
  assign write_small = use_small ? write : '0;
  assign read_large = use_small ? '0 : read;
  assign read_small = use_small ? read : '0;
  assign end_large = use_small ? '0 : frame_end;
  assign end_small = use_small ? frame_end : '0;

  logic                          ready_large;
  logic                          ready_small;
  pool_tcptx_t                   status_large;
  pool_tcptx_t                   status_small;
  pool_arb_t                     answer_large;
  pool_arb_t                     answer_small;
  logic                          read_ready_large;
  logic                          read_ready_small;
  logic                          read_valid_large;
  logic                          read_valid_small;
  logic        [ GFT_WORD_W-1:0] read_data_large;
  logic        [ GFT_WORD_W-1:0] read_data_small;
  logic        [GFT_QUOTA_W-1:0] cells_large      [GFT_SESSIONS];
  logic        [GFT_QUOTA_W-1:0] cells_small      [GFT_SESSIONS];
  logic        [   GFT_CELL_W:0] free_large;
  logic        [   GFT_CELL_W:0] free_small;

  gft_tx_pool #(
      .NUM_CELLS(GFT_POOL_CELLS)
  ) u_large (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_all_ready       (ready_large),
      .sess_pool_op         (op_large),
      .tcprx_pool_snd_una   (snd_una),
      .tcptx_pool_req       (request_large),
      .pool_tcptx_status    (status_large),
      .arb_pool_req         (lookup_large),
      .pool_arb_message     (answer_large),
      .frame_pool_write     (write_large),
      .frame_pool_read      (read_large),
      .pool_frame_read_ready(read_ready_large),
      .pool_frame_read_valid(read_valid_large),
      .pool_frame_read_data (read_data_large),
      .frame_pool_frame_end (end_large),
      .pool_all_cells       (cells_large),
      .pool_all_free_count  (free_large)
  );

  gft_tx_pool #(
      .NUM_CELLS(8)
  ) u_small (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_all_ready       (ready_small),
      .sess_pool_op         (op_small),
      .tcprx_pool_snd_una   (snd_una),
      .tcptx_pool_req       (request_small),
      .pool_tcptx_status    (status_small),
      .arb_pool_req         (lookup_small),
      .pool_arb_message     (answer_small),
      .frame_pool_write     (write_small),
      .frame_pool_read      (read_small),
      .pool_frame_read_ready(read_ready_small),
      .pool_frame_read_valid(read_valid_small),
      .pool_frame_read_data (read_data_small),
      .frame_pool_frame_end (end_small),
      .pool_all_cells       (cells_small),
      .pool_all_free_count  (free_small)
  );

  // Cell counts come from the pool_all_cells ports.
  /* verilator lint_off UNUSEDSIGNAL */
  pool_tcptx_t status;
  /* verilator lint_on UNUSEDSIGNAL */
  pool_arb_t   answer;

  assign status = use_small ? status_small : status_large;
  assign answer = use_small ? answer_small : answer_large;
  assign ready = use_small ? ready_small : ready_large;
  assign avail = status.avail;
  assign generation = status.generation;
  assign ready_cells = status.ready;
  assign prefetch = status.prefetch;
  assign busy = status.busy;
  assign free_count = use_small ? free_small : free_large;
  assign answer_valid = answer.valid;
  assign answer_present = answer.present;
  assign answer_hold = answer.hold;
  assign answer_seq = answer.message.seq;
  assign answer_length = answer.message.length;
  assign answer_payload_sum = answer.message.payload_sum;
  assign answer_lane4 = answer.message.start_lane4;
  assign answer_cells = answer.message.cells;
  assign read_ready = use_small ? read_ready_small : read_ready_large;
  assign read_data_valid = use_small ? read_valid_small : read_valid_large;
  assign read_data = use_small ? read_data_small : read_data_large;

  always_comb begin
    for (int s = 0; s < GFT_SESSIONS; s++) begin
      cells_flat[GFT_QUOTA_W*s+:GFT_QUOTA_W] = use_small ? cells_small[s] : cells_large[s];
    end
  end

endmodule
