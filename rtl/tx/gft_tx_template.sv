// Template store: message RAM, descriptors and the per-template summary.
// Register requests are served when the payload fetch leaves the RAM port
// free and no accepted order still has to read the template. A commit checks
// the staged descriptor, then sums the template lines with the late and
// compensation bytes masked and publishes the summary the arm decision uses.
// A written line makes its template invalid until the next commit.
module gft_tx_template
  import gft_pkg::*;
  import gft_tx_frame_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access
    input  gft_template_req_t                        regs_template_req,
    output gft_template_status_t                     template_regs_status,
    input  logic                 [GFT_TEMPLATES-1:0] frame_template_in_use,

    // Summaries and live descriptors
    output gft_template_info_t template_all_info[GFT_TEMPLATES],
    output gft_template_desc_t template_all_desc[GFT_TEMPLATES],

    // Payload fetch, one line the cycle after the read
    input  logic                  fetch_template_read,
    input  logic [           7:0] fetch_template_addr,
    output logic [GFT_WORD_W-1:0] template_fetch_data
);

  localparam int unsigned LINES = 16;
  localparam int unsigned LINE_BYTES = GFT_WORD_BYTES;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned SUM16_W = 20;

  typedef enum logic [2:0] {
    IDLE,
    CHECK,
    APPLY,
    SUMMING,
    FOLD,
    FINISH
  } state_e;

  gft_template_req_t                      request;
  gft_template_desc_t                     staged       [GFT_TEMPLATES];
  gft_template_desc_t                     live         [GFT_TEMPLATES];
  logic               [GFT_TEMPLATES-1:0] valid;
  logic                                   status_error;
  logic               [             15:0] status_sum;

  assign request = regs_template_req;

  // Descriptor check
  logic               [GFT_TEMPLATE_W-1:0] sum_template;
  gft_template_desc_t                      check_desc;
  logic                                    check_ok;
  logic               [               3:0] check_lane4;
  logic               [               9:0] late_end     [GFT_LATE_FIELDS];
  logic               [               9:0] comp_end;

  always_comb begin
    check_ok = check_desc.length >= GFT_MSG_LEN_W'(GFT_MSG_MIN)
               && check_desc.length <= GFT_MSG_LEN_W'(GFT_MSG_MAX);
    comp_end = {1'b0, check_desc.comp_offset} + 10'd2;
    for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
      if (check_desc.late_en[i]) begin
        if (check_desc.late_size[i] == 4'd0 || check_desc.late_size[i] > 4'd8) begin
          check_ok = 1'b0;
        end
        if (late_end[i] > check_desc.length) begin
          check_ok = 1'b0;
        end
        if (late_end[i] > {1'b0, check_desc.comp_offset}
            && comp_end > {1'b0, check_desc.late_offset[i]}) begin
          check_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
      for (int j = i + 1; j < GFT_LATE_FIELDS; j++) begin
        if (check_desc.late_en[i] && check_desc.late_en[j]
            && late_end[i] > {1'b0, check_desc.late_offset[j]}
            && late_end[j] > {1'b0, check_desc.late_offset[i]}) begin
          check_ok = 1'b0;
        end
      end
    end
    if (comp_end > check_desc.length) begin
      check_ok = 1'b0;
    end
  end

  // Start lane per layout {ts, vlan}: fewer fields across a block edge wins
  always_comb begin
    for (int layout = 0; layout < 4; layout++) begin
      logic [2:0] cross0;
      logic [2:0] cross4;
      logic [2:0] header;
      cross0 = '0;
      cross4 = '0;
      header = 3'(header_length(layout[1], layout[0]));
      for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
        logic [2:0] lane0_at;
        logic [2:0] lane4_at;
        lane0_at = header + check_desc.late_offset[i][2:0];
        lane4_at = lane0_at + 3'd4;
        if (check_desc.late_en[i]) begin
          if ({1'b0, lane0_at} + check_desc.late_size[i] > 4'd8) begin
            cross0 = cross0 + 3'd1;
          end
          if ({1'b0, lane4_at} + check_desc.late_size[i] > 4'd8) begin
            cross4 = cross4 + 3'd1;
          end
        end
      end
      check_lane4[layout] = cross4 < cross0;
    end
  end

  // Sequencer
  state_e       state;
  logic   [3:0] read_line;
  logic   [3:0] last_line;
  logic         blocked;
  logic         settled;
  logic         port_free;
  logic         sum_read;
  logic         reads_done;
  logic         done;

  assign blocked   = frame_template_in_use[request.template_id];

  // A write line or commit of a valid template first makes it invalid and
  // acts a cycle later. An arm that saw the template valid is accepted by
  // then and shows in frame_template_in_use, so it blocks the request until
  // its frame has read the old content.
  assign settled   = !valid[request.template_id];
  assign port_free = !fetch_template_read;
  assign sum_read  = state == SUMMING && !reads_done && port_free;

  // The descriptor under check is copied first so the check starts from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_desc <= '0;
      for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
        late_end[i] <= '0;
      end
    end else if (state == IDLE && request.valid && request.op == GFT_TMPL_COMMIT) begin
      check_desc <= staged[request.template_id];
      for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
        late_end[i] <= {1'b0, staged[request.template_id].late_offset[i]}
                       + {6'd0, staged[request.template_id].late_size[i]};
      end
    end
  end

  logic       checked_ok;
  logic [3:0] checked_lane4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_ok    <= 1'b0;
      checked_lane4 <= '0;
    end else if (state == CHECK) begin
      checked_ok    <= check_ok;
      checked_lane4 <= check_lane4;
    end
  end

  // Line sum pipeline
  logic                  line_pending;
  logic [           3:0] line_pending_index;
  logic [GFT_WORD_W-1:0] masked_line;
  logic                  masked_valid;
  logic [   SUM16_W-1:0] line_sum;
  logic [   SUM16_W-1:0] line_sum_q;
  logic                  line_sum_valid;
  logic [     ACC_W-1:0] accumulator;
  logic [           3:0] lines_summed;
  logic [LINE_BYTES-1:0] keep_bytes;

  // Bytes of a line below a message offset
  function automatic logic [LINE_BYTES-1:0] below(input logic [9:0] limit, input logic [3:0] line);
    logic [10:0] relative;
    logic [LINE_BYTES-1:0] mask;
    relative = {1'b0, limit} - {2'b0, line, 5'd0};
    for (int b = 0; b < LINE_BYTES; b++) begin
      mask[b] = !relative[10] && relative > 11'(b);
    end
    return mask;
  endfunction

  always_comb begin
    keep_bytes = below(check_desc.length, line_pending_index);
    for (int i = 0; i < GFT_LATE_FIELDS; i++) begin
      if (check_desc.late_en[i]) begin
        keep_bytes =
            keep_bytes & ~(below({1'b0, check_desc.late_offset[i]} +{6'd0, check_desc.late_size[i]},
                                 line_pending_index) & ~below({1'b0, check_desc.late_offset[i]},
                                                              line_pending_index));
      end
    end
    keep_bytes = keep_bytes & ~(below({1'b0, check_desc.comp_offset} + 10'd2, line_pending_index)
                                & ~below({1'b0, check_desc.comp_offset}, line_pending_index));
  end

  always_comb begin
    logic [SUM16_W-1:0] total;
    total = '0;
    for (int w = 0; w < LINE_BYTES / 2; w++) begin
      total = total + {4'd0, masked_line[16*w+:8], masked_line[16*w+8+:8]};
    end
    line_sum = total;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pending       <= 1'b0;
      line_pending_index <= '0;
      masked_valid       <= 1'b0;
      masked_line        <= '0;
      line_sum_valid     <= 1'b0;
      accumulator        <= '0;
      lines_summed       <= '0;
    end else begin
      line_pending <= sum_read;
      if (sum_read) begin
        line_pending_index <= read_line;
      end

      masked_valid <= line_pending;
      if (line_pending) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          masked_line[8*b+:8] <= keep_bytes[b] ? template_fetch_data[8*b+:8] : 8'h00;
        end
      end

      line_sum_valid <= masked_valid;
      if (state == IDLE) begin
        accumulator  <= '0;
        lines_summed <= '0;
      end else if (line_sum_valid) begin
        accumulator  <= accumulator + ACC_W'(line_sum_q);
        lines_summed <= lines_summed + 4'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_sum_q <= '0;
    end else if (masked_valid) begin
      line_sum_q <= line_sum;
    end
  end

  // Template sum
  logic [15:0] template_sum;
  logic [16:0] acc_once;

  assign acc_once = {1'b0, accumulator[15:0]} + {9'd0, accumulator[ACC_W-1:16]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      template_sum <= '0;
    end else if (state == FOLD) begin
      template_sum <= acc_once[15:0] + {15'd0, acc_once[16]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= IDLE;
      sum_template <= '0;
      read_line    <= '0;
      last_line    <= '0;
      reads_done   <= 1'b0;
    end else begin
      unique case (state)
        IDLE: begin
          if (request.valid && request.op == GFT_TMPL_COMMIT && !blocked && settled) begin
            state        <= CHECK;
            sum_template <= request.template_id;
          end
        end
        CHECK:   state <= APPLY;
        APPLY: begin
          state      <= checked_ok ? SUMMING : IDLE;
          read_line  <= '0;
          last_line  <= 4'((check_desc.length - 10'd1) >> 5);
          reads_done <= 1'b0;
        end
        SUMMING: begin
          if (sum_read) begin
            read_line  <= read_line + 4'd1;
            reads_done <= read_line == last_line;
          end
          if (reads_done && line_sum_valid && lines_summed == last_line) begin
            state <= FOLD;
          end
        end
        FOLD:    state <= FINISH;
        FINISH:  state <= IDLE;
        default: state <= IDLE;
      endcase
    end
  end

  // Request completion
  logic write_line_now;

  assign write_line_now = request.valid && request.op == GFT_TMPL_WRITE_LINE && state == IDLE
                          && !blocked && settled && port_free;

  always_comb begin
    done = 1'b0;
    if (state == FINISH || (state == APPLY && !checked_ok)) begin
      done = 1'b1;
    end else if (state == IDLE && request.valid && !blocked) begin
      unique case (request.op)
        GFT_TMPL_WRITE_LINE: done = settled && port_free;
        GFT_TMPL_WRITE_DESC: done = 1'b1;
        GFT_TMPL_COMMIT:     done = 1'b0;
        GFT_TMPL_INVALIDATE: done = 1'b1;
        default:             done = 1'b0;
      endcase
    end
  end

  // Descriptors, valid bits, summaries and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid        <= '0;
      status_error <= 1'b0;
      status_sum   <= '0;
      for (int t = 0; t < GFT_TEMPLATES; t++) begin
        staged[t]            <= '0;
        live[t]              <= '0;
        template_all_info[t] <= '0;
      end
    end else begin
      if (state == IDLE && request.valid && !blocked) begin
        unique case (request.op)
          GFT_TMPL_WRITE_DESC: staged[request.template_id] <= request.desc;
          default:             valid[request.template_id] <= 1'b0;
        endcase
      end
      if (state == APPLY) begin
        if (checked_ok) begin
          live[sum_template]                    <= check_desc;
          template_all_info[sum_template].lane4 <= checked_lane4;
        end else begin
          status_error <= 1'b1;
        end
      end
      if (state == FINISH) begin
        valid[sum_template] <= 1'b1;
        template_all_info[sum_template].length <= check_desc.length;
        template_all_info[sum_template].late_en <= check_desc.late_en;
        template_all_info[sum_template].payload_sum <= gft_ones_add(
            template_sum, check_desc.declared_sum
        );
        status_error <= 1'b0;
        status_sum <= template_sum;
      end
      for (int t = 0; t < GFT_TEMPLATES; t++) begin
        template_all_info[t].valid <= valid[t]
                                      && !(state == IDLE && request.valid && !blocked
                                           && request.template_id == GFT_TEMPLATE_W'(t)
                                           && request.op != GFT_TMPL_WRITE_DESC);
      end
    end
  end

  assign template_all_desc = live;

  // Status, with the outcome visible in the cycle the request is taken
  logic refused_now;

  assign refused_now = state == APPLY && !checked_ok;

  always_comb begin
    template_regs_status.ready = done;
    template_regs_status.error = refused_now || (status_error && state != FINISH);
    template_regs_status.sum   = state == FINISH ? template_sum : status_sum;
  end

  // Template RAM, template t line w at 16t + w
  logic       ram_enable;
  logic       ram_write;
  logic [7:0] ram_addr;

  always_comb begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = fetch_template_addr;
    if (fetch_template_read) begin
      ram_enable = 1'b1;
    end else if (write_line_now) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = {request.template_id, request.word};
    end else if (sum_read) begin
      ram_enable = 1'b1;
      ram_addr   = {sum_template, read_line};
    end
  end

  gft_ram_sp #(
      .WIDTH(GFT_WORD_W),
      .DEPTH(GFT_TEMPLATES * LINES)
  ) u_template_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(request.line),
      .rdata(template_fetch_data)
  );

endmodule
