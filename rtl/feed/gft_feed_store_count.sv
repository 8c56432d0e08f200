// Cell grants and per-feed cell counts of the packet store. A feed's count
// holds its stored cells and its reserved ones, and the store's available
// count is every cell that is neither. Grants are decided on the counts of
// the request cycle and answered from a register in the next.
module gft_feed_store_count
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS   = GFT_FEED_CELLS,
    localparam int unsigned COUNT_W = GFT_FEED_COUNT_CELLS_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input gft_feed_feed_cfg_t [GFT_FEED_FEEDS-1:0] regs_store_feed_cfg,

    input  gft_feed_alloc_req_t                      decide_store_alloc,
    output gft_feed_alloc_t                          store_decide_alloc,
    input  logic                [GFT_FEED_LINES-1:0] grant_room,
    output logic                [GFT_FEED_LINES-1:0] grant_push,

    // Cells leaving a feed's count
    // Counts need the feed and the number of cells only
    /* verilator lint_off UNUSEDSIGNAL */
    input gft_feed_chain_t                                                   decide_chain,
    input gft_feed_chain_t                                                   read_free,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [GFT_FEED_LINES-1:0]                              release_valid,
    input logic            [GFT_FEED_LINES-1:0][             GFT_FEED_W-1:0] release_feed,
    input logic            [GFT_FEED_LINES-1:0][GFT_FEED_PACKET_CELLS_W-1:0] release_cells,

    output logic [       COUNT_W-1:0]              available,
    output logic [GFT_FEED_FEEDS-1:0][COUNT_W-1:0] feed_cells
);

  localparam int unsigned RESERVE = GFT_FEED_PACKET_CELLS_MAX;
  localparam int unsigned SUM_W = COUNT_W + 1;

  // Grant decision
  logic [SUM_W-1:0] request_cells;
  logic [SUM_W-1:0] feed_after;
  logic [SUM_W-1:0] floor_cells;
  logic             over_quota;
  logic             below_floor;
  logic             too_full;
  logic             grant;

  assign request_cells = SUM_W'(decide_store_alloc.cells);
  assign feed_after = SUM_W'(feed_cells[decide_store_alloc.feed]) + request_cells;
  assign floor_cells = decide_store_alloc.covers_expected ? request_cells : request_cells + SUM_W'(RESERVE);
  assign over_quota = feed_after > SUM_W'(regs_store_feed_cfg[decide_store_alloc.feed].quota);

  // A refusal that only keeps the reserve is not reported as full, because
  // the decision unit declares a gap lost on a full store and the reserve is
  // there for the packet that fills it. A line whose grant queue is full is
  // refused as full, and so is every request before the sweep ends.
  assign below_floor = SUM_W'(available) < floor_cells;
  assign too_full = (SUM_W'(available) < request_cells) || !grant_room[decide_store_alloc.line] || !init_done;
  assign grant = decide_store_alloc.valid && !over_quota && !below_floor && !too_full;

  always_comb begin
    grant_push = '0;
    grant_push[decide_store_alloc.line] = grant;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_decide_alloc <= '0;
    end else begin
      store_decide_alloc.valid <= decide_store_alloc.valid;
      store_decide_alloc.grant <= grant;
      store_decide_alloc.refuse_quota <= decide_store_alloc.valid && over_quota;
      store_decide_alloc.refuse_full <= decide_store_alloc.valid && too_full;
    end
  end

  // Cells back per feed in this cycle
  logic                                   chain_free;
  logic [GFT_FEED_FEEDS-1:0][COUNT_W-1:0] feed_back;
  logic [       COUNT_W-1:0]              total_back;
  logic [       COUNT_W-1:0]              total_granted;

  assign chain_free = init_done && decide_chain.valid && (decide_chain.op == GFT_FEED_CHAIN_FREE);

  always_comb begin
    for (int f = 0; f < GFT_FEED_FEEDS; f++) begin
      feed_back[f] = '0;
      if (chain_free && (decide_chain.feed == GFT_FEED_W'(f))) begin
        feed_back[f] = feed_back[f] + decide_chain.cells;
      end
      if (read_free.valid && (read_free.feed == GFT_FEED_W'(f))) begin
        feed_back[f] = feed_back[f] + read_free.cells;
      end
      for (int line = 0; line < GFT_FEED_LINES; line++) begin
        if (release_valid[line] && (release_feed[line] == GFT_FEED_W'(f))) begin
          feed_back[f] = feed_back[f] + COUNT_W'(release_cells[line]);
        end
      end
    end

    total_back = '0;
    if (chain_free) begin
      total_back = total_back + decide_chain.cells;
    end
    if (read_free.valid) begin
      total_back = total_back + read_free.cells;
    end
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      if (release_valid[line]) begin
        total_back = total_back + COUNT_W'(release_cells[line]);
      end
    end

    total_granted = grant ? COUNT_W'(decide_store_alloc.cells) : '0;
  end

  // Counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available <= COUNT_W'(CELLS);
    end else if (grant || (total_back != '0)) begin
      available <= available + total_back - total_granted;
    end
  end

  for (genvar f = 0; f < GFT_FEED_FEEDS; f++) begin : g_feed
    logic [COUNT_W-1:0] feed_granted;

    assign feed_granted = (grant && (decide_store_alloc.feed == GFT_FEED_W'(f))) ?
        COUNT_W'(decide_store_alloc.cells) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feed_cells[f] <= '0;
      end else if ((feed_granted != '0) || (feed_back[f] != '0)) begin
        feed_cells[f] <= feed_cells[f] + feed_granted - feed_back[f];
      end
    end
  end

endmodule
