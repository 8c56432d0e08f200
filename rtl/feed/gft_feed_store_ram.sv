// Data RAM and descriptors of the packet store. The single-port data RAM is
// shared by the two line writers and the chain reader in fixed slots of four
// cycles, and the descriptors are written with a packet's last RAM word and
// read by the reader.
module gft_feed_store_ram
  import gft_feed_pkg::*;
#(
    parameter  int unsigned CELLS  = GFT_FEED_CELLS,
    localparam int unsigned CELL_W = $clog2(CELLS),
    localparam int unsigned ADDR_W = CELL_W + 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [GFT_FEED_LINES-1:0]                     writer_request,
    input  logic [GFT_FEED_LINES-1:0]                     writer_urgent,
    output logic [GFT_FEED_LINES-1:0]                     writer_grant,
    input  logic [GFT_FEED_LINES-1:0]                     writer_write,
    input  logic [GFT_FEED_LINES-1:0][        ADDR_W-1:0] writer_addr,
    input  logic [GFT_FEED_LINES-1:0][GFT_FEED_RAM_W-1:0] writer_data,

    input  logic                      reader_request,
    output logic                      reader_grant,
    input  logic [        ADDR_W-1:0] reader_addr,
    output logic [GFT_FEED_RAM_W-1:0] read_data,

    input logic [GFT_FEED_LINES-1:0]                     descriptor_write,
    input logic [GFT_FEED_LINES-1:0][        CELL_W-1:0] descriptor_write_cell,
    input logic [GFT_FEED_LINES-1:0][GFT_FEED_LEN_W-1:0] descriptor_write_length,

    input  logic                      descriptor_read,
    input  logic [        CELL_W-1:0] descriptor_read_cell,
    output logic [GFT_FEED_LEN_W-1:0] descriptor_read_length
);

  localparam int unsigned RAM_DEPTH = CELLS * GFT_FEED_CELL_BYTES * 8 / GFT_FEED_RAM_W;

  typedef enum logic [1:0] {
    SLOT_A,
    SLOT_B,
    SLOT_READ,
    SLOT_SPARE
  } slot_e;

  // RAM slots. Each slot has its own first claimant and lends itself in a
  // fixed order when that one has nothing to do. The spare slot goes first to
  // a writer with two words waiting, so a short packet end never backs up.
  slot_e slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= SLOT_A;
    end else begin
      slot <= slot_e'(slot + 1'b1);
    end
  end

  always_comb begin
    writer_grant = '0;
    reader_grant = 1'b0;
    unique case (slot)
      SLOT_A: begin
        if (writer_request[0]) writer_grant[0] = 1'b1;
        else if (reader_request) reader_grant = 1'b1;
        else writer_grant[1] = writer_request[1];
      end
      SLOT_B: begin
        if (writer_request[1]) writer_grant[1] = 1'b1;
        else if (reader_request) reader_grant = 1'b1;
        else writer_grant[0] = writer_request[0];
      end
      SLOT_READ: begin
        if (reader_request) reader_grant = 1'b1;
        else if (writer_request[0]) writer_grant[0] = 1'b1;
        else writer_grant[1] = writer_request[1];
      end
      default: begin
        if (writer_urgent[0]) writer_grant[0] = 1'b1;
        else if (writer_urgent[1]) writer_grant[1] = 1'b1;
        else if (reader_request) reader_grant = 1'b1;
        else if (writer_request[0]) writer_grant[0] = 1'b1;
        else writer_grant[1] = writer_request[1];
      end
    endcase
  end

  // Data RAM
  logic                      ram_enable;
  logic                      ram_write_enable;
  logic [        ADDR_W-1:0] ram_addr;
  logic [GFT_FEED_RAM_W-1:0] ram_write_data;

  always_comb begin
    ram_enable = reader_grant;
    ram_write_enable = 1'b0;
    ram_addr = reader_addr;
    ram_write_data = writer_data[0];
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      if (writer_grant[line]) begin
        ram_enable = writer_write[line];
        ram_write_enable = 1'b1;
        ram_addr = writer_addr[line];
        ram_write_data = writer_data[line];
      end
    end
  end

  gft_ram_sp #(
      .WIDTH(GFT_FEED_RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_data (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write_enable),
      .addr (ram_addr),
      .wdata(ram_write_data),
      .rdata(read_data)
  );

  // Descriptors, written with a packet's last RAM word, so by one writer at a
  // time
  logic                      descriptor_write_any;
  logic [        CELL_W-1:0] descriptor_cell;
  logic [GFT_FEED_LEN_W-1:0] descriptor_length;

  always_comb begin
    descriptor_write_any = 1'b0;
    descriptor_cell = descriptor_write_cell[0];
    descriptor_length = descriptor_write_length[0];
    for (int line = 0; line < GFT_FEED_LINES; line++) begin
      if (descriptor_write[line]) begin
        descriptor_write_any = 1'b1;
        descriptor_cell = descriptor_write_cell[line];
        descriptor_length = descriptor_write_length[line];
      end
    end
  end

  gft_ram_1r1w #(
      .WIDTH(GFT_FEED_LEN_W),
      .DEPTH(CELLS)
  ) u_descriptors (
      .clk    (clk),
      .rd_en  (descriptor_read),
      .rd_addr(descriptor_read_cell),
      .rd_data(descriptor_read_length),
      .wr_en  (descriptor_write_any),
      .wr_addr(descriptor_cell),
      .wr_data(descriptor_length)
  );

endmodule
