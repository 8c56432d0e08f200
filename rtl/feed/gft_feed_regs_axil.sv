// AXI4-Lite slave of the feed handler registers, one read and one write in flight
module gft_feed_regs_axil #(
    parameter int unsigned READ_STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic port_open,

    // AXI4-Lite
    input  logic        host_regs_awvalid,
    output logic        regs_host_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole words, so the byte offset is not decoded
    input  logic [15:0] host_regs_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        host_regs_wvalid,
    output logic        regs_host_wready,
    input  logic [31:0] host_regs_wdata,
    output logic        regs_host_bvalid,
    input  logic        host_regs_bready,
    output logic [ 1:0] regs_host_bresp,
    input  logic        host_regs_arvalid,
    output logic        regs_host_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // As for the write address
    input  logic [15:0] host_regs_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        regs_host_rvalid,
    input  logic        host_regs_rready,
    output logic [31:0] regs_host_rdata,
    output logic [ 1:0] regs_host_rresp,

    // Register file side
    output logic        write_valid,
    output logic [13:0] write_word,
    output logic [31:0] write_data,
    output logic        read_valid,
    output logic [13:0] read_word,
    input  logic [31:0] read_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Write address and data are taken in any order and held to the response
  logic aw_held;
  logic w_held;
  logic write_done;

  assign regs_host_awready = port_open && !aw_held;
  assign regs_host_wready = port_open && !w_held;
  assign write_valid = aw_held && w_held && !write_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held    <= 1'b0;
      w_held     <= 1'b0;
      write_done <= 1'b0;
    end else if (regs_host_bvalid && host_regs_bready) begin
      aw_held    <= 1'b0;
      w_held     <= 1'b0;
      write_done <= 1'b0;
    end else begin
      if (host_regs_awvalid && regs_host_awready) begin
        aw_held <= 1'b1;
      end
      if (host_regs_wvalid && regs_host_wready) begin
        w_held <= 1'b1;
      end
      if (write_valid) begin
        write_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_word <= '0;
    end else if (host_regs_awvalid && regs_host_awready) begin
      write_word <= host_regs_awaddr[15:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_data <= '0;
    end else if (host_regs_wvalid && regs_host_wready) begin
      write_data <= host_regs_wdata;
    end
  end

  assign regs_host_bvalid = write_done;
  assign regs_host_bresp  = RESP_OKAY;

  // Read address registered, data READ_STAGES cycles later
  logic                   read_held;
  logic [READ_STAGES-1:0] read_stage;

  assign regs_host_arready = port_open && !read_held;
  assign read_valid = read_stage[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held        <= 1'b0;
      read_stage       <= '0;
      regs_host_rvalid <= 1'b0;
    end else begin
      read_stage <= {read_stage[READ_STAGES-2:0], host_regs_arvalid && regs_host_arready};
      if (host_regs_arvalid && regs_host_arready) begin
        read_held <= 1'b1;
      end else if (regs_host_rvalid && host_regs_rready) begin
        read_held <= 1'b0;
      end
      if (read_stage[READ_STAGES-1]) begin
        regs_host_rvalid <= 1'b1;
      end else if (host_regs_rready) begin
        regs_host_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_word <= '0;
    end else if (host_regs_arvalid && regs_host_arready) begin
      read_word <= host_regs_araddr[15:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_host_rdata <= '0;
    end else if (read_stage[READ_STAGES-1]) begin
      regs_host_rdata <= read_data;
    end
  end

  assign regs_host_rresp = RESP_OKAY;

endmodule
