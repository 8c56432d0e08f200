// Retransmit pool: the cell store (gft_tx_pool_cells) and the per-session
// message lists (gft_tx_pool_lists), kept as two children so that each is
// laid out on its own.
module gft_tx_pool
  import gft_pkg::*;
  import gft_txc_pkg::*;
#(
    parameter int unsigned NUM_CELLS = GFT_POOL_CELLS
) (
    input logic clk,
    input logic rst_n,

    output logic pool_all_ready,

    input gft_session_op_t sess_pool_op,
    input logic [31:0] tcprx_pool_snd_una[GFT_SESSIONS],

    input  tcptx_pool_t tcptx_pool_req,
    output pool_tcptx_t pool_tcptx_status,

    input  arb_pool_t arb_pool_req,
    output pool_arb_t pool_arb_message,

    input  gft_pool_write_t                  frame_pool_write,
    input  gft_pool_read_t                   frame_pool_read,
    output logic                             pool_frame_read_ready,
    output logic                             pool_frame_read_valid,
    output logic            [GFT_WORD_W-1:0] pool_frame_read_data,
    input  gft_frame_end_t                   frame_pool_frame_end,

    output logic [GFT_QUOTA_W-1:0] pool_all_cells     [GFT_SESSIONS],
    output logic [   GFT_CELL_W:0] pool_all_free_count
);

  localparam int unsigned CELL_INDEX_W = $clog2(NUM_CELLS);

  typedef logic [CELL_INDEX_W-1:0] cell_index_t;

  // Between the cell store and the lists
  cell_index_t                     reserve_cells   [GFT_MSG_CELLS];
  logic                            written_valid;
  cell_index_t                     written_cell;
  logic                            return_room;
  logic                            reclaim_push;
  logic        [GFT_SESSION_W-1:0] reclaim_session;
  logic        [  TXC_COUNT_W-1:0] reclaim_count;
  cell_index_t                     reclaim_cell    [GFT_MSG_CELLS];
  logic        [ GFT_SESSIONS-1:0] list_busy;

  gft_tx_pool_cells #(
      .NUM_CELLS(NUM_CELLS)
  ) u_cells (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pool_all_ready       (pool_all_ready),
      .tcptx_pool_req       (tcptx_pool_req),
      .pool_tcptx_status    (pool_tcptx_status),
      .frame_pool_write     (frame_pool_write),
      .frame_pool_read      (frame_pool_read),
      .pool_frame_read_ready(pool_frame_read_ready),
      .pool_frame_read_valid(pool_frame_read_valid),
      .pool_frame_read_data (pool_frame_read_data),
      .pool_all_cells       (pool_all_cells),
      .pool_all_free_count  (pool_all_free_count),
      .reserve_cells        (reserve_cells),
      .written_valid        (written_valid),
      .written_cell         (written_cell),
      .return_room          (return_room),
      .reclaim_push         (reclaim_push),
      .reclaim_session      (reclaim_session),
      .reclaim_count        (reclaim_count),
      .reclaim_cell         (reclaim_cell),
      .list_busy            (list_busy)
  );

  gft_tx_pool_lists #(
      .NUM_CELLS(NUM_CELLS)
  ) u_lists (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sess_pool_op        (sess_pool_op),
      .tcprx_pool_snd_una  (tcprx_pool_snd_una),
      .commit              (tcptx_pool_req.commit),
      .reserve_valid       (tcptx_pool_req.reserve_valid),
      .reserve_count       (tcptx_pool_req.reserve_count),
      .reserve_cells       (reserve_cells),
      .written_valid       (written_valid),
      .written_cell        (written_cell),
      .arb_pool_req        (arb_pool_req),
      .pool_arb_message    (pool_arb_message),
      .frame_pool_frame_end(frame_pool_frame_end),
      .return_room         (return_room),
      .reclaim_push        (reclaim_push),
      .reclaim_session     (reclaim_session),
      .reclaim_count       (reclaim_count),
      .reclaim_cell        (reclaim_cell),
      .list_busy           (list_busy)
  );

endmodule
