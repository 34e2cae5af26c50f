// LDL^H factoring engine

module esm_ldl_engine (
    input clk,
    input rst_n,
    input reg_dp_clear,
    input go,
    input load_wen,
    input [4:0] load_addr,
    input [415:0] load_data,
    input start,
    input [24:0] start_floor,
    input [7:0] start_exp,
    input [15:0] start_mask,
    input start_incomplete,
    input [8:0] start_prb,
    input start_hbank,
    output busy,
    output req_valid,
    output [24:0] req_pivot,
    input resp_valid,
    input [23:0] resp_recip,
    input [4:0] resp_bitlen,
    output out_valid,
    output [3:0] out_idx,
    output [511:0] out_word,
    output [8:0] out_prb,
    output out_hbank,
    output out_floored
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] PH_DOT = 2'd0;
  localparam [1:0] PH_WAIT = 2'd1;
  localparam [1:0] PH_LMUL = 2'd2;
  localparam [1:0] PH_OUT = 2'd3;
  localparam [4:0] GRID_LAST = 5'd23;
  localparam integer ENTRY_W = 48;
  localparam integer W_ENTRY_W = 52;
  localparam signed [31:0] W_MAX = 32'sd33554431;
  localparam signed [31:0] W_MIN = -32'sd33554432;

  // Column-major index of a strictly lower entry
  function [6:0] lower_base;
    input [3:0] column;
    begin
      case (column)
        4'd0: lower_base = 7'd0;
        4'd1: lower_base = 7'd15;
        4'd2: lower_base = 7'd29;
        4'd3: lower_base = 7'd42;
        4'd4: lower_base = 7'd54;
        4'd5: lower_base = 7'd65;
        4'd6: lower_base = 7'd75;
        4'd7: lower_base = 7'd84;
        4'd8: lower_base = 7'd92;
        4'd9: lower_base = 7'd99;
        4'd10: lower_base = 7'd105;
        4'd11: lower_base = 7'd110;
        4'd12: lower_base = 7'd114;
        4'd13: lower_base = 7'd117;
        default: lower_base = 7'd119;
      endcase
    end
  endfunction

  // Row-major index of the first upper entry of a row
  function [7:0] upper_base;
    input [3:0] row;
    begin
      case (row)
        4'd0: upper_base = 8'd0;
        4'd1: upper_base = 8'd16;
        4'd2: upper_base = 8'd31;
        4'd3: upper_base = 8'd45;
        4'd4: upper_base = 8'd58;
        4'd5: upper_base = 8'd70;
        4'd6: upper_base = 8'd81;
        4'd7: upper_base = 8'd91;
        4'd8: upper_base = 8'd100;
        4'd9: upper_base = 8'd108;
        4'd10: upper_base = 8'd115;
        4'd11: upper_base = 8'd121;
        4'd12: upper_base = 8'd126;
        4'd13: upper_base = 8'd130;
        4'd14: upper_base = 8'd133;
        default: upper_base = 8'd135;
      endcase
    end
  endfunction

  // Reciprocal request slot of each column
  function [4:0] request_slot;
    input [3:0] column;
    begin
      case (column)
        4'd0: request_slot = 5'd15;
        4'd1: request_slot = 5'd14;
        4'd2: request_slot = 5'd13;
        4'd3: request_slot = 5'd12;
        4'd4: request_slot = 5'd17;
        4'd5: request_slot = 5'd6;
        4'd6: request_slot = 5'd2;
        4'd7: request_slot = 5'd3;
        4'd8: request_slot = 5'd7;
        4'd9: request_slot = 5'd16;
        4'd10: request_slot = 5'd18;
        4'd11: request_slot = 5'd19;
        4'd12: request_slot = 5'd20;
        4'd13: request_slot = 5'd4;
        4'd14: request_slot = 5'd8;
        default: request_slot = 5'd9;
      endcase
    end
  endfunction

  // Cycles the W rows of a column still need before its L products read them
  function [3:0] drain_cycles;
    input [3:0] column;
    begin
      if (column >= 4'd5 && column <= 4'd14) drain_cycles = column - 4'd4;
      else drain_cycles = 4'd0;
    end
  endfunction

  // Word and slot of an L entry index below 120, ten entries to a word
  function [7:0] word_and_slot;
    input [6:0] index;
    reg [6:0] threshold;
    reg [3:0] word;
    reg [3:0] word_start;
    integer step;
    begin
      threshold = 7'd0;
      word = 4'd0;
      word_start = 4'd0;
      for (step = 1; step < 12; step = step + 1) begin
        threshold = threshold + 7'd10;
        if (index >= threshold) begin
          word = step[3:0];
          word_start = threshold[3:0];
        end
      end
      word_and_slot = {word, index[3:0] - word_start};
    end
  endfunction

  // Control state
  reg pending_q;
  reg running_q;
  reg [1:0] phase_q;
  reg [3:0] column_q;
  reg [3:0] row_q;
  reg [3:0] inner_q;
  reg [3:0] drain_q;
  reg [4:0] grid_phase_q;
  reg recip_have_q;
  reg request_pending_q;
  reg [24:0] request_pivot_q;
  reg req_valid_q;
  reg [24:0] req_pivot_q;
  reg [3:0] out_count_q;
  reg out_read_q;
  reg [3:0] out_idx_q;
  reg [3:0] part_count_q;
  reg [3:0] part_word_q;
  reg part_write_q;

  // PRB parameters
  reg [24:0] floor_q;
  reg signed [7:0] exp_q;
  reg [15:0] mask_q;
  reg incomplete_q;
  reg [8:0] prb_q;
  reg hbank_q;
  reg [15:0] floored_q;
  reg [4:0] bitlen_q[0:15];
  reg [23:0] recip_q;
  reg [511:0] dinv_word_q;
  reg [479:0] part_word_data_q;

  // Registered issue, which addresses the RAMs
  reg read_valid_a;
  reg read_dot_a;
  reg read_lmul_a;
  reg read_first_a;
  reg read_zero_a;
  reg read_last_a;
  reg [3:0] read_row_a;
  reg [3:0] read_inner_a;
  reg [4:0] matrix_addr_a;
  reg [2:0] lane_a;
  reg [6:0] w_raddr_a;
  reg [3:0] l_word_a;
  reg [3:0] l_slot_a;

  // Issue decode
  wire [3:0] slots_per_acc = (column_q == 4'd0) ? 4'd1 : column_q;
  wire issue_dot = running_q && (phase_q == PH_DOT);
  wire issue_lmul = running_q && (phase_q == PH_LMUL);
  wire issue = issue_dot || issue_lmul;
  wire issue_first = (inner_q == 4'd0);
  wire issue_last = (inner_q == slots_per_acc - 4'd1);
  wire [3:0] w_column = issue_lmul ? column_q : inner_q;
  wire [6:0] w_raddr = lower_base(w_column) + {3'd0, row_q} - {3'd0, w_column} - 7'd1;
  wire [6:0] l_index = lower_base(inner_q) + {3'd0, column_q} - {3'd0, inner_q} - 7'd1;
  wire [7:0] l_position = word_and_slot(l_index);
  wire [3:0] l_word = l_position[7:4];
  wire [3:0] l_slot = l_position[3:0];
  wire [7:0] g_index = upper_base(column_q) + {4'd0, row_q} - {4'd0, column_q};

  // RAM ports
  wire [415:0] matrix_rdata;
  wire [W_ENTRY_W-1:0] w_rdata;
  wire [479:0] l_rdata;
  wire w_wen;
  wire [6:0] w_waddr;
  wire [W_ENTRY_W-1:0] w_wdata;
  wire out_phase = running_q && (phase_q == PH_OUT);
  wire [3:0] l_raddr = out_phase ? out_count_q : l_word_a;

  esm_ram_1r1w #(
      .DEPTH(17),
      .WIDTH(416)
  ) u_matrix_ram (
      .clk  (clk),
      .ren  (read_valid_a),
      .raddr(matrix_addr_a),
      .rdata(matrix_rdata),
      .wen  (load_wen),
      .waddr(load_addr),
      .wdata(load_data)
  );

  esm_ram_1r1w #(
      .DEPTH(120),
      .WIDTH(W_ENTRY_W)
  ) u_w_ram (
      .clk  (clk),
      .ren  (read_valid_a),
      .raddr(w_raddr_a),
      .rdata(w_rdata),
      .wen  (w_wen),
      .waddr(w_waddr),
      .wdata(w_wdata)
  );

  esm_ram_1r1w #(
      .DEPTH(12),
      .WIDTH(480)
  ) u_l_ram (
      .clk  (clk),
      .ren  (read_dot_a || out_phase),
      .raddr(l_raddr),
      .rdata(l_rdata),
      .wen  (part_write_q),
      .waddr(part_word_q),
      .wdata(part_word_data_q)
  );

  // Sequence the columns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= 1'b0;
      running_q   <= 1'b0;
      phase_q     <= PH_DOT;
      column_q    <= 4'd0;
      row_q       <= 4'd0;
      inner_q     <= 4'd0;
      drain_q     <= 4'd0;
      out_count_q <= 4'd0;
    end else if (reg_dp_clear) begin
      pending_q   <= 1'b0;
      running_q   <= 1'b0;
      phase_q     <= PH_DOT;
      column_q    <= 4'd0;
      row_q       <= 4'd0;
      inner_q     <= 4'd0;
      drain_q     <= 4'd0;
      out_count_q <= 4'd0;
    end else begin
      if (start) pending_q <= 1'b1;
      if (drain_q != 4'd0) drain_q <= drain_q - 4'd1;

      if (go) begin
        pending_q <= 1'b0;
        running_q <= 1'b1;
        phase_q   <= PH_DOT;
        column_q  <= 4'd0;
        row_q     <= 4'd0;
        inner_q   <= 4'd0;
      end else if (running_q) begin
        case (phase_q)
          PH_DOT: begin
            if (issue_last) begin
              inner_q <= 4'd0;
              if (row_q == 4'd15) begin
                phase_q <= PH_WAIT;
                drain_q <= drain_cycles(column_q);
              end else begin
                row_q <= row_q + 4'd1;
              end
            end else begin
              inner_q <= inner_q + 4'd1;
            end
          end
          PH_WAIT: begin
            if (recip_have_q && drain_q == 4'd0) begin
              if (column_q == 4'd15) begin
                phase_q     <= PH_OUT;
                out_count_q <= 4'd0;
              end else begin
                phase_q <= PH_LMUL;
                row_q   <= column_q + 4'd1;
              end
            end
          end
          PH_LMUL: begin
            if (row_q == 4'd15) begin
              phase_q  <= PH_DOT;
              column_q <= column_q + 4'd1;
              row_q    <= column_q + 4'd1;
              inner_q  <= 4'd0;
            end else begin
              row_q <= row_q + 4'd1;
            end
          end
          default: begin
            if (out_count_q == 4'd13) begin
              running_q <= 1'b0;
            end else begin
              out_count_q <= out_count_q + 4'd1;
            end
          end
        endcase
      end
    end
  end

  // Follow the grid phase, which is 0 in the cycle of go
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_phase_q <= 5'd0;
    end else if (reg_dp_clear) begin
      grid_phase_q <= 5'd0;
    end else if (go) begin
      grid_phase_q <= 5'd1;
    end else if (grid_phase_q == GRID_LAST) begin
      grid_phase_q <= 5'd0;
    end else begin
      grid_phase_q <= grid_phase_q + 5'd1;
    end
  end

  // Latch the PRB parameters
  always @(posedge clk) begin
    if (start) begin
      floor_q      <= start_floor;
      exp_q        <= start_exp;
      mask_q       <= start_mask;
      incomplete_q <= start_incomplete;
      prb_q        <= start_prb;
      hbank_q      <= start_hbank;
    end
  end

  // Register the issue and its RAM addresses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_a <= 1'b0;
      read_dot_a   <= 1'b0;
    end else if (reg_dp_clear) begin
      read_valid_a <= 1'b0;
      read_dot_a   <= 1'b0;
    end else begin
      read_valid_a <= issue;
      read_dot_a   <= issue_dot;
    end
  end

  always @(posedge clk) begin
    read_lmul_a   <= issue_lmul;
    read_first_a  <= issue_first;
    read_zero_a   <= issue_dot && (column_q == 4'd0);
    read_last_a   <= issue_last;
    read_row_a    <= row_q;
    read_inner_a  <= w_column;
    matrix_addr_a <= g_index[7:3];
    lane_a        <= g_index[2:0];
    w_raddr_a     <= w_raddr;
    l_word_a      <= l_word;
    l_slot_a      <= l_slot;
  end

  // Multiply and accumulate
  wire lmul_s8;
  wire signed [23:0] lval_re_s8;
  wire signed [23:0] lval_im_s8;
  wire acc_done_q;
  wire acc_pivot_q;
  wire [3:0] acc_row_q;
  wire signed [31:0] acc_re_q;
  wire signed [31:0] acc_im_q;
  wire [79:0] bitlens;

  genvar pivot;
  generate
    for (pivot = 0; pivot < 16; pivot = pivot + 1) begin : g_bitlen
      assign bitlens[pivot*5+:5] = bitlen_q[pivot];
    end
  endgenerate

  esm_ldl_mac u_mac (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_dp_clear    (reg_dp_clear),
      .read_valid_a    (read_valid_a),
      .read_lmul_a     (read_lmul_a),
      .read_first_a    (read_first_a),
      .read_zero_a     (read_zero_a),
      .read_last_a     (read_last_a),
      .read_row_a      (read_row_a),
      .read_inner_a    (read_inner_a),
      .lane_a          (lane_a),
      .l_word_a        (l_word_a),
      .l_slot_a        (l_slot_a),
      .part_word_q     (part_word_q),
      .part_word_data_q(part_word_data_q),
      .matrix_rdata    (matrix_rdata),
      .w_rdata         (w_rdata),
      .l_rdata         (l_rdata),
      .recip_q         (recip_q),
      .bitlens         (bitlens),
      .column_q        (column_q),
      .lmul_s8         (lmul_s8),
      .lval_re_s8      (lval_re_s8),
      .lval_im_s8      (lval_im_s8),
      .acc_done_q      (acc_done_q),
      .acc_pivot_q     (acc_pivot_q),
      .acc_row_q       (acc_row_q),
      .acc_re_q        (acc_re_q),
      .acc_im_q        (acc_im_q)
  );

  // Write W entries
  // The saturated value fits 26 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] w_re_sat = (acc_re_q > W_MAX) ? W_MAX : (acc_re_q < W_MIN) ? W_MIN : acc_re_q;
  wire signed [31:0] w_im_sat = (acc_im_q > W_MAX) ? W_MAX : (acc_im_q < W_MIN) ? W_MIN : acc_im_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_wen   = acc_done_q && !acc_pivot_q;
  assign w_waddr = lower_base(column_q) + {3'd0, acc_row_q} - {3'd0, column_q} - 7'd1;
  assign w_wdata = {w_im_sat[25:0], w_re_sat[25:0]};

  // Clamp the pivot
  wire floor_valid;
  wire [24:0] floor_pivot;
  wire floor_flag;

  esm_ldl_floor u_floor (
      .clk(clk),
      .rst_n(rst_n),
      .reg_dp_clear(reg_dp_clear),
      .in_valid(acc_done_q && acc_pivot_q),
      .in_acc(acc_re_q),
      .in_active(mask_q[column_q]),
      .in_floor(floor_q),
      .out_valid(floor_valid),
      .out_pivot(floor_pivot),
      .out_floored(floor_flag)
  );

  // Request the reciprocal in the column's own slot
  wire request_now = request_pending_q && (grid_phase_q == request_slot(column_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q <= 1'b0;
      recip_have_q      <= 1'b0;
    end else if (reg_dp_clear) begin
      request_pending_q <= 1'b0;
      recip_have_q      <= 1'b0;
    end else begin
      if (floor_valid) request_pending_q <= 1'b1;
      else if (request_now) request_pending_q <= 1'b0;

      if (resp_valid) recip_have_q <= 1'b1;
      else if (phase_q == PH_WAIT && recip_have_q && drain_q == 4'd0) recip_have_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (floor_valid) request_pivot_q <= floor_pivot;
  end

  // Register the request, which crosses the engine array to the reciprocal
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_pivot_q <= 25'd0;
    end else if (reg_dp_clear) begin
      req_valid_q <= 1'b0;
      req_pivot_q <= 25'd0;
    end else begin
      req_valid_q <= request_now;
      req_pivot_q <= request_now ? request_pivot_q : 25'd0;
    end
  end

  // Keep the reciprocal, the bit length and the record entry
  wire signed [9:0] dinv_exp_full = -10'sd23 - {5'd0, resp_bitlen} - {{2{exp_q[7]}}, exp_q};
  wire [7:0] dinv_exp = (dinv_exp_full > 10'sd127) ? 8'd127 :
      (dinv_exp_full < -10'sd128) ? 8'd128 : dinv_exp_full[7:0];

  always @(posedge clk) begin
    if (resp_valid) begin
      recip_q <= resp_recip;
      bitlen_q[column_q] <= resp_bitlen;
      dinv_word_q[column_q*FAC_DINV_ENTRY_W+:FAC_DINV_ENTRY_W] <=
          mask_q[column_q] ? {dinv_exp, resp_recip} : 32'd0;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      floored_q <= 16'd0;
    end else if (floor_valid && floor_flag) begin
      floored_q[column_q] <= 1'b1;
    end
  end

  // Collect L entries into record words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_count_q <= 4'd0;
      part_word_q  <= 4'd0;
      part_write_q <= 1'b0;
    end else if (reg_dp_clear || go) begin
      part_count_q <= 4'd0;
      part_word_q  <= 4'd0;
      part_write_q <= 1'b0;
    end else begin
      part_write_q <= lmul_s8 && (part_count_q == 4'd9);
      if (part_write_q) part_word_q <= part_word_q + 4'd1;
      if (lmul_s8) part_count_q <= (part_count_q == 4'd9) ? 4'd0 : part_count_q + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (lmul_s8) begin
      case (part_count_q)
        4'd0: part_word_data_q[0+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd1: part_word_data_q[48+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd2: part_word_data_q[96+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd3: part_word_data_q[144+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd4: part_word_data_q[192+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd5: part_word_data_q[240+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd6: part_word_data_q[288+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd7: part_word_data_q[336+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        4'd8: part_word_data_q[384+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        default: part_word_data_q[432+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
      endcase
    end
  end

  // Send the record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_q <= 1'b0;
    end else begin
      out_read_q <= running_q && (phase_q == PH_OUT) && !reg_dp_clear;
    end
  end

  always @(posedge clk) begin
    out_idx_q <= out_count_q;
  end

  wire [119:0] column_exps;
  genvar column;
  generate
    for (column = 0; column < 15; column = column + 1) begin : g_colexp
      /* verilator lint_off UNUSEDSIGNAL */
      wire [4:0] column_bitlen = bitlen_q[column];
      /* verilator lint_on UNUSEDSIGNAL */
      assign column_exps[column*8+:8] = 8'd0 - (8'd10 + {4'd0, column_bitlen[4:1]});
    end
  endgenerate

  wire [511:0] meta_word = {
    350'd0, incomplete_q, 1'b1, floored_q & mask_q, mask_q, exp_q, column_exps
  };
  wire [511:0] record_word = (out_idx_q == FAC_DINV_WORD[3:0]) ? dinv_word_q :
      (out_idx_q == FAC_META_WORD[3:0]) ? meta_word : {32'd0, l_rdata};

  assign busy        = pending_q || running_q;
  assign req_valid   = req_valid_q;
  assign req_pivot   = req_pivot_q;
  assign out_valid   = out_read_q;
  assign out_idx     = out_read_q ? out_idx_q : 4'd0;
  assign out_word    = out_read_q ? record_word : 512'd0;
  assign out_prb     = out_read_q ? prb_q : 9'd0;
  assign out_hbank   = out_read_q && hbank_q;
  assign out_floored = out_read_q && (out_idx_q == FAC_META_WORD[3:0]) && (|(floored_q & mask_q));

endmodule
