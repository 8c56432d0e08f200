// Template content assertions for gft_tx_template
module gft_tx_template_checker
  import gft_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   write_line_now,
    /* verilator lint_off UNUSEDSIGNAL */
    // Struct ports are taken whole; each property reads a few fields
    input gft_template_req_t                      request,
    input gft_template_info_t                     template_all_info    [GFT_TEMPLATES],
    /* verilator lint_on UNUSEDSIGNAL */
    input gft_template_desc_t                     template_all_desc    [GFT_TEMPLATES],
    input logic               [GFT_TEMPLATES-1:0] frame_template_in_use
);

  // What an order sends changes only while no arm can take the template and
  // no accepted order still reads it, so its sum always matches its bytes.
  a_line_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_line_now |-> !template_all_info[request.template_id].valid
                         && !frame_template_in_use[request.template_id])
  else
    $error(
        "gft_tx_template: line written into template %0d while valid or in use", request.template_id
    );

  for (genvar t = 0; t < GFT_TEMPLATES; t++) begin : g_template
    gft_template_desc_t desc_before;
    logic               quiet_before;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_before  <= '0;
        quiet_before <= 1'b1;
      end else begin
        desc_before  <= template_all_desc[t];
        quiet_before <= !template_all_info[t].valid && !frame_template_in_use[t];
      end
    end

    a_desc_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        template_all_desc[t] != desc_before |-> quiet_before)
    else $error("gft_tx_template: descriptor of template %0d changed while valid or in use", t);
  end

endmodule

bind gft_tx_template gft_tx_template_checker u_tx_template_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .write_line_now       (write_line_now),
    .request              (request),
    .template_all_info    (template_all_info),
    .template_all_desc    (template_all_desc),
    .frame_template_in_use(frame_template_in_use)
);
