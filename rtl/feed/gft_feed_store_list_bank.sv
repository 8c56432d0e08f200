// One bank of the packet store's cell links, the cells whose upper cell bits
// equal BANK. Every link port of the list writes here through its own decode,
// and the list head, the cell after it and the reader's cell are read here in
// the same cycle. A read of a cell of another bank answers zero, so the
// answers of all banks are ORed by their users.
module gft_feed_store_list_bank
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS      = GFT_FEED_CELLS,
    parameter  int unsigned BANKS      = 4,
    parameter  int unsigned BANK       = 0,
    parameter  int unsigned WRITES     = 7,
    localparam int unsigned CELL_W     = $clog2(CELLS),
    localparam int unsigned BANK_CELLS = CELLS / BANKS,
    localparam int unsigned LOCAL_W    = $clog2(BANK_CELLS)
) (
    input logic clk,

    // Later ports take precedence
    input logic [WRITES-1:0]             write_valid,
    input logic [WRITES-1:0][CELL_W-1:0] write_cell,
    input logic [WRITES-1:0][CELL_W-1:0] write_next,

    input  logic [CELL_W-1:0] list_head,
    output logic [CELL_W-1:0] list_head_link,
    input  logic [CELL_W-1:0] list_second,
    output logic [CELL_W-1:0] list_second_link,
    input  logic [CELL_W-1:0] walk_cell,
    output logic [CELL_W-1:0] walk_link
);

  localparam int unsigned BANK_W = CELL_W - LOCAL_W;

  // A packed vector, so that synthesis builds the links from flops with a
  // decoded write per port instead of looking for a RAM
  logic [BANK_CELLS-1:0][CELL_W-1:0] link;

  function automatic logic in_bank(input logic [BANK_W-1:0] bank_bits);
    return bank_bits == BANK_W'(BANK);
  endfunction

  // Link writes. Legal traffic never writes one cell from two ports.
  always_ff @(posedge clk) begin
    for (int port = 0; port < WRITES; port++) begin
      if (write_valid[port] && in_bank(write_cell[port][CELL_W-1:LOCAL_W])) begin
        link[write_cell[port][LOCAL_W-1:0]] <= write_next[port];
      end
    end
  end

  // Link reads
  assign list_head_link = in_bank(list_head[CELL_W-1:LOCAL_W]) ? link[list_head[LOCAL_W-1:0]] : '0;
  assign list_second_link = in_bank(list_second[CELL_W-1:LOCAL_W]) ? link[list_second[LOCAL_W-1:0]] : '0;
  assign walk_link = in_bank(walk_cell[CELL_W-1:LOCAL_W]) ? link[walk_cell[LOCAL_W-1:0]] : '0;

endmodule
