// Frame builder: builds order, retransmission, pure ACK and host frames into
// wire-lane pre-blocks and presents one merged pre-block per gearbox load. It
// holds only the wiring of its parts, so that each part can be laid out alone.
module gft_tx_frame
  import gft_pkg::*;
  import gft_tx_frame_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    gbx_frame_load,
    input gft_link_t               pcsrx_frame_link,
    input gft_global_cfg_t         regs_frame_gcfg,
    input logic             [31:0] regs_frame_us_count,
    input gft_session_cfg_t        sess_frame_cfg       [GFT_SESSIONS],
    input gft_session_op_t         sess_frame_op,
    input logic             [31:0] tcprx_frame_rcv_nxt  [GFT_SESSIONS],
    input logic             [31:0] tcprx_frame_ts_recent[GFT_SESSIONS],
    input logic             [15:0] rxbuf_frame_window   [GFT_SESSIONS],

    // Commands and order decisions
    input  logic                                arb_frame_cmd_valid,
    input  gft_frame_cmd_t                      arb_frame_cmd,
    output logic                                frame_arb_ready,
    input  gft_order_event_t                    tcptx_frame_commit,
    input  gft_order_event_t                    tcptx_frame_abort,
    output gft_order_event_t                    frame_tcptx_late_miss,
    output gft_order_event_t                    frame_tcptx_no_commit,
    output gft_order_event_t                    frame_tcptx_order_start,
    input  logic                                stg_frame_late_valid,
    input  logic               [GFT_LATE_W-1:0] stg_frame_late_index,
    input  logic               [          63:0] stg_frame_late_value,
    output gft_frame_end_t                      frame_all_frame_end,
    output gft_template_info_t                  frame_all_template_info[GFT_TEMPLATES],

    // MAC
    output logic                frame_mactx_valid,
    output gft_preblock_t       frame_mactx_preblock,
    output logic                frame_mactx_start,
    output logic                frame_mactx_start_lane4,
    input  logic                mactx_frame_pop,
    input  logic          [1:0] mactx_frame_start_ok,
    input  logic                mactx_frame_end,

    // Pool
    output gft_pool_write_t                  frame_pool_write,
    output gft_pool_read_t                   frame_pool_read,
    input  logic                             pool_frame_read_ready,
    input  logic                             pool_frame_read_valid,
    input  logic            [GFT_WORD_W-1:0] pool_frame_read_data,

    // Host frames
    input  gft_host_word_t slow_frame_host_word,
    output gft_host_read_t frame_slow_host_read,

    // Registers
    input  gft_template_req_t    regs_frame_template,
    output gft_template_status_t frame_regs_template,
    output gft_events_t          frame_regs_events
);

  // Part wires
  gft_template_desc_t                             template_desc       [GFT_TEMPLATES];
  logic               [  GFT_TEMPLATES-1:0]       template_in_use;
  logic                                           fetch_template_read;
  logic               [                7:0]       fetch_template_addr;
  logic               [     GFT_WORD_W-1:0]       template_fetch_data;
  logic                                           header_start;
  logic                                           header_ts;
  logic                                           header_vlan;
  logic               [      HDR_BYTES-1:0][ 7:0] header_bytes;
  logic               [               31:0]       header_ack;
  logic               [               31:0]       header_right_edge;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker
  logic               [   GFT_SESSIONS-1:0]       header_image_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           late_accept;
  gft_template_desc_t                             late_desc;
  logic                                           late_ts;
  logic                                           late_vlan;
  logic               [GFT_LATE_FIELDS-1:0][63:0] late_value          [            2];
  logic               [               15:0]       late_comp           [            2];
  logic               [GFT_LATE_FIELDS-1:0]       late_received       [            2];
  logic                                           late_duplicate;
  logic                                           build_start;
  gft_frame_cmd_t                                 build_cmd;
  logic                                           build_lane4;
  logic                                           build_host_lane4;
  logic                                           build_stop;
  gft_template_desc_t                             block_desc;
  logic               [                2:0]       block_room;
  logic                                           fetch_valid;
  logic               [               63:0]       fetch_data;
  logic                                           fetch_last;
  logic               [                7:0]       fetch_keep;
  logic                                           fetch_primed;
  logic                                           fetch_take;
  logic                                           fetch_host_read;
  logic                                           block_push;
  entry_t                                         block_entry;
  logic                                           block_push_second;
  entry_t                                         block_entry_second;
  geometry_t                                      block_geometry;
  logic                                           copy_start;
  logic                                           copy_valid;
  logic               [          BLK_W-1:0]       copy_index;
  logic               [               63:0]       copy_data;
  logic                                           copy_flush;

  // Layout bits of every session
  logic               [   GFT_SESSIONS-1:0]       session_ts;
  logic               [   GFT_SESSIONS-1:0]       session_vlan;

  for (genvar s = 0; s < GFT_SESSIONS; s++) begin : g_layout
    assign session_ts[s]   = sess_frame_cfg[s].ts_en;
    assign session_vlan[s] = sess_frame_cfg[s].vlan_en;
  end

  // Start selection, pre-block FIFO, merge and reports
  gft_tx_frame_control u_control (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .gbx_frame_load          (gbx_frame_load),
      .pcsrx_frame_link        (pcsrx_frame_link),
      .sess_frame_ts           (session_ts),
      .sess_frame_vlan         (session_vlan),
      .arb_frame_cmd_valid     (arb_frame_cmd_valid),
      .arb_frame_cmd           (arb_frame_cmd),
      .frame_arb_ready         (frame_arb_ready),
      .tcptx_frame_commit      (tcptx_frame_commit),
      .tcptx_frame_abort       (tcptx_frame_abort),
      .frame_tcptx_late_miss   (frame_tcptx_late_miss),
      .frame_tcptx_no_commit   (frame_tcptx_no_commit),
      .frame_tcptx_order_start (frame_tcptx_order_start),
      .frame_all_frame_end     (frame_all_frame_end),
      .frame_mactx_valid       (frame_mactx_valid),
      .frame_mactx_preblock    (frame_mactx_preblock),
      .frame_mactx_start       (frame_mactx_start),
      .frame_mactx_start_lane4 (frame_mactx_start_lane4),
      .mactx_frame_pop         (mactx_frame_pop),
      .mactx_frame_start_ok    (mactx_frame_start_ok),
      .mactx_frame_end         (mactx_frame_end),
      .frame_slow_host_read    (frame_slow_host_read),
      .frame_regs_events       (frame_regs_events),
      .template_all_desc       (template_desc),
      .frame_template_in_use   (template_in_use),
      .build_header_start      (header_start),
      .header_frame_ack        (header_ack),
      .header_frame_right_edge (header_right_edge),
      .header_frame_first      (header_bytes[7:0]),
      .frame_late_accept       (late_accept),
      .frame_late_desc         (late_desc),
      .frame_late_ts           (late_ts),
      .frame_late_vlan         (late_vlan),
      .late_merge_value        (late_value),
      .late_merge_comp         (late_comp),
      .late_merge_received     (late_received),
      .late_regs_duplicate     (late_duplicate),
      .frame_build_start       (build_start),
      .frame_build_cmd         (build_cmd),
      .frame_build_lane4       (build_lane4),
      .frame_build_host_lane4  (build_host_lane4),
      .frame_build_stop        (build_stop),
      .frame_block_desc        (block_desc),
      .frame_block_room        (block_room),
      .fetch_build_primed      (fetch_primed),
      .fetch_host_read         (fetch_host_read),
      .block_frame_push        (block_push),
      .block_frame_entry       (block_entry),
      .block_frame_push_second (block_push_second),
      .block_frame_entry_second(block_entry_second),
      .frame_copy_start        (copy_start),
      .frame_copy_valid        (copy_valid),
      .frame_copy_index        (copy_index),
      .frame_copy_data         (copy_data),
      .frame_copy_flush        (copy_flush)
  );

  // Templates
  gft_tx_template u_template (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_template_req    (regs_frame_template),
      .template_regs_status (frame_regs_template),
      .frame_template_in_use(template_in_use),
      .template_all_info    (frame_all_template_info),
      .template_all_desc    (template_desc),
      .fetch_template_read  (fetch_template_read),
      .fetch_template_addr  (fetch_template_addr),
      .template_fetch_data  (template_fetch_data)
  );

  // Headers
  gft_tx_header u_header (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_frame_gcfg         (regs_frame_gcfg),
      .regs_frame_us_count     (regs_frame_us_count),
      .sess_frame_cfg          (sess_frame_cfg),
      .sess_frame_op           (sess_frame_op),
      .tcprx_frame_rcv_nxt     (tcprx_frame_rcv_nxt),
      .tcprx_frame_ts_recent   (tcprx_frame_ts_recent),
      .rxbuf_frame_window      (rxbuf_frame_window),
      .build_header_start      (header_start),
      .build_header_cmd        (build_cmd),
      .header_build_ts         (header_ts),
      .header_build_vlan       (header_vlan),
      .header_build_bytes      (header_bytes),
      .header_frame_ack        (header_ack),
      .header_frame_right_edge (header_right_edge),
      .header_check_image_ready(header_image_ready)
  );

  // Late fields
  gft_tx_late u_late (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_late_accept   (late_accept),
      .frame_late_bank     (arb_frame_cmd.bank),
      .frame_late_desc     (late_desc),
      .frame_late_ts       (late_ts),
      .frame_late_vlan     (late_vlan),
      .frame_late_lane4    (arb_frame_cmd.start_lane4),
      .tcptx_frame_commit  (tcptx_frame_commit),
      .tcptx_frame_abort   (tcptx_frame_abort),
      .frame_late_miss     (frame_tcptx_late_miss),
      .frame_late_no_commit(frame_tcptx_no_commit),
      .stg_frame_late_valid(stg_frame_late_valid),
      .stg_frame_late_index(stg_frame_late_index),
      .stg_frame_late_value(stg_frame_late_value),
      .late_merge_value    (late_value),
      .late_merge_comp     (late_comp),
      .late_merge_received (late_received),
      .late_regs_duplicate (late_duplicate)
  );

  // Payload fetch
  gft_tx_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_fetch_start    (build_start),
      .frame_fetch_cmd      (build_cmd),
      .frame_fetch_stop     (build_stop),
      .fetch_template_read  (fetch_template_read),
      .fetch_template_addr  (fetch_template_addr),
      .template_fetch_data  (template_fetch_data),
      .frame_pool_read      (frame_pool_read),
      .pool_frame_read_ready(pool_frame_read_ready),
      .pool_frame_read_valid(pool_frame_read_valid),
      .pool_frame_read_data (pool_frame_read_data),
      .slow_frame_host_word (slow_frame_host_word),
      .fetch_host_read      (fetch_host_read),
      .fetch_build_valid    (fetch_valid),
      .fetch_build_data     (fetch_data),
      .fetch_build_last     (fetch_last),
      .fetch_build_keep     (fetch_keep),
      .fetch_build_primed   (fetch_primed),
      .build_fetch_take     (fetch_take)
  );

  // Block builder
  gft_tx_block u_block (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frame_block_start       (build_start),
      .frame_block_cmd         (build_cmd),
      .frame_block_lane4       (build_lane4),
      .frame_block_host_lane4  (build_host_lane4),
      .frame_block_desc        (block_desc),
      .frame_block_stop        (build_stop),
      .header_build_ts         (header_ts),
      .header_build_vlan       (header_vlan),
      .header_build_bytes      (header_bytes),
      .fetch_build_valid       (fetch_valid),
      .fetch_build_data        (fetch_data),
      .fetch_build_last        (fetch_last),
      .fetch_build_keep        (fetch_keep),
      .build_fetch_take        (fetch_take),
      .frame_block_room        (block_room),
      .block_frame_push        (block_push),
      .block_frame_entry       (block_entry),
      .block_frame_push_second (block_push_second),
      .block_frame_entry_second(block_entry_second),
      .block_frame_geometry    (block_geometry)
  );

  // Pool copy of loaded orders
  gft_tx_pool_copy u_pool_copy (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_copy_start     (copy_start),
      .frame_copy_cells     (build_cmd.cells),
      .frame_copy_generation(build_cmd.generation),
      .block_copy_geometry  (block_geometry),
      .frame_copy_valid     (copy_valid),
      .frame_copy_index     (copy_index),
      .frame_copy_data      (copy_data),
      .frame_copy_flush     (copy_flush),
      .frame_pool_write     (frame_pool_write)
  );

endmodule
