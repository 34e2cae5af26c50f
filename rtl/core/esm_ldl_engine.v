// LDL^H factoring engine

module esm_ldl_engine (
    clk,
    rst_n,
    reg_dp_clear,
    go,
    load_wen,
    load_addr,
    load_data,
    start,
    start_floor,
    start_exp,
    start_mask,
    start_incomplete,
    start_prb,
    start_hbank,
    busy,
    req_valid,
    req_pivot,
    resp_valid,
    resp_recip,
    resp_bitlen,
    out_valid,
    out_idx,
    out_word,
    out_prb,
    out_hbank,
    out_floored
);

  // Shared include files declare more localparams than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_link.vh"
  `include "esm_factor.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire go;
  input wire load_wen;
  input wire [LINK_PART_W-1:0] load_addr;
  input wire [LDL_LOAD_W-1:0] load_data;
  input wire start;
  input wire [LDL_PIVOT_W-1:0] start_floor;
  input wire [EXP_W-1:0] start_exp;
  input wire [NUM_LAYERS-1:0] start_mask;
  input wire start_incomplete;
  input wire [PRB_W-1:0] start_prb;
  input wire start_hbank;
  output wire busy;
  output wire req_valid;
  output wire [LDL_PIVOT_W-1:0] req_pivot;
  input wire resp_valid;
  input wire [FAC_DINV_MANT_W-1:0] resp_recip;
  input wire [LDL_BITLEN_W-1:0] resp_bitlen;
  output wire out_valid;
  output wire [FAC_WORD_IDX_W-1:0] out_idx;
  output wire [FAC_WORD_W-1:0] out_word;
  output wire [PRB_W-1:0] out_prb;
  output wire out_hbank;
  output wire out_floored;

  localparam integer PH_W = 2;
  localparam [PH_W-1:0] PH_DOT = 0;
  localparam [PH_W-1:0] PH_WAIT = 1;
  localparam [PH_W-1:0] PH_LMUL = 2;
  localparam [PH_W-1:0] PH_OUT = 3;
  localparam [PRB_PHASE_W-1:0] GRID_LAST = PRB_PERIOD[PRB_PHASE_W-1:0] - 1'b1;
  localparam integer ENTRY_W = FAC_L_ENTRY_W;
  localparam integer W_ENTRY_W = LDL_ENTRY_CPLX_W;
  localparam signed [LDL_ACC_W-1:0] W_MAX = (1 << (LDL_ENTRY_W - 1)) - 1;
  localparam signed [LDL_ACC_W-1:0] W_MIN = -(1 << (LDL_ENTRY_W - 1));
  localparam [LAYER_W-1:0] FIRST_LAYER = {LAYER_W{1'b0}};
  localparam [LAYER_W-1:0] ONE_LAYER = {{(LAYER_W - 1) {1'b0}}, 1'b1};
  localparam [LAYER_W-1:0] LAST_LAYER = NUM_LAYERS[LAYER_W-1:0] - 1'b1;
  localparam [FAC_WORD_IDX_W-1:0] FIRST_WORD = {FAC_WORD_IDX_W{1'b0}};
  localparam [FAC_WORD_IDX_W-1:0] LAST_WORD = FAC_WORDS[FAC_WORD_IDX_W-1:0] - 1'b1;
  localparam [FAC_WORD_IDX_W-1:0] DINV_WORD = FAC_DINV_WORD[FAC_WORD_IDX_W-1:0];
  localparam [FAC_WORD_IDX_W-1:0] META_WORD = FAC_META_WORD[FAC_WORD_IDX_W-1:0];
  localparam [FAC_L_SLOT_W-1:0] FIRST_SLOT = {FAC_L_SLOT_W{1'b0}};
  localparam [FAC_L_SLOT_W-1:0] LAST_SLOT = FAC_L_PER_WORD[FAC_L_SLOT_W-1:0] - 1'b1;
  localparam integer DRAIN_W = 4;
  localparam [LAYER_W-1:0] DRAIN_FIRST = 5;
  localparam [LAYER_W-1:0] DRAIN_LAST = 14;
  localparam signed [EXP_W+1:0] DINV_EXP_BIAS = FAC_DINV_MANT_W[EXP_W+1:0] - 1'b1;
  localparam [EXP_W-1:0] EXP_CODE_MAX = {1'b0, {(EXP_W - 1) {1'b1}}};
  localparam [EXP_W-1:0] EXP_CODE_MIN = {1'b1, {(EXP_W - 1) {1'b0}}};
  localparam signed [EXP_W+1:0] DINV_EXP_MAX = {{2{EXP_CODE_MAX[EXP_W-1]}}, EXP_CODE_MAX};
  localparam signed [EXP_W+1:0] DINV_EXP_MIN = {{2{EXP_CODE_MIN[EXP_W-1]}}, EXP_CODE_MIN};
  localparam [FAC_COLEXP_W-1:0] COLEXP_BASE = 10;
  localparam integer LOWER_PAD_W = LDL_LOWER_W - LAYER_W;
  localparam integer UPPER_PAD_W = LDL_UPPER_W - LAYER_W;

  // Column-major index of a strictly lower entry
  function [LDL_LOWER_W-1:0] lower_base;
    input [LAYER_W-1:0] column;
    begin
      case (column)
        0: lower_base = 0;
        1: lower_base = 15;
        2: lower_base = 29;
        3: lower_base = 42;
        4: lower_base = 54;
        5: lower_base = 65;
        6: lower_base = 75;
        7: lower_base = 84;
        8: lower_base = 92;
        9: lower_base = 99;
        10: lower_base = 105;
        11: lower_base = 110;
        12: lower_base = 114;
        13: lower_base = 117;
        default: lower_base = 119;
      endcase
    end
  endfunction

  // Row-major index of the first upper entry of a row
  function [LDL_UPPER_W-1:0] upper_base;
    input [LAYER_W-1:0] row;
    begin
      case (row)
        0: upper_base = 0;
        1: upper_base = 16;
        2: upper_base = 31;
        3: upper_base = 45;
        4: upper_base = 58;
        5: upper_base = 70;
        6: upper_base = 81;
        7: upper_base = 91;
        8: upper_base = 100;
        9: upper_base = 108;
        10: upper_base = 115;
        11: upper_base = 121;
        12: upper_base = 126;
        13: upper_base = 130;
        14: upper_base = 133;
        default: upper_base = 135;
      endcase
    end
  endfunction

  // Reciprocal request slot of each column
  function [PRB_PHASE_W-1:0] request_slot;
    input [LAYER_W-1:0] column;
    begin
      case (column)
        0: request_slot = 15;
        1: request_slot = 14;
        2: request_slot = 13;
        3: request_slot = 12;
        4: request_slot = 17;
        5: request_slot = 6;
        6: request_slot = 2;
        7: request_slot = 3;
        8: request_slot = 7;
        9: request_slot = 16;
        10: request_slot = 18;
        11: request_slot = 19;
        12: request_slot = 20;
        13: request_slot = 4;
        14: request_slot = 8;
        default: request_slot = 9;
      endcase
    end
  endfunction

  // Cycles the W rows of a column still need before its L products read them
  function [DRAIN_W-1:0] drain_cycles;
    input [LAYER_W-1:0] column;
    begin
      if (column >= DRAIN_FIRST && column <= DRAIN_LAST)
        drain_cycles = column - (DRAIN_FIRST - 1'b1);
      else drain_cycles = {DRAIN_W{1'b0}};
    end
  endfunction

  // Word and slot of an L entry index below 120, ten entries to a word
  function [FAC_WORD_IDX_W+FAC_L_SLOT_W-1:0] word_and_slot;
    input [LDL_LOWER_W-1:0] index;
    reg [LDL_LOWER_W-1:0] threshold;
    reg [FAC_WORD_IDX_W-1:0] word;
    reg [FAC_L_SLOT_W-1:0] word_start;
    integer step;
    begin
      threshold = {LDL_LOWER_W{1'b0}};
      word = FIRST_WORD;
      word_start = FIRST_SLOT;
      for (step = 1; step < FAC_L_WORDS; step = step + 1) begin
        threshold = threshold + FAC_L_PER_WORD[LDL_LOWER_W-1:0];
        if (index >= threshold) begin
          word = step[FAC_WORD_IDX_W-1:0];
          word_start = threshold[FAC_L_SLOT_W-1:0];
        end
      end
      word_and_slot = {word, index[FAC_L_SLOT_W-1:0] - word_start};
    end
  endfunction

  // Control state
  reg pending_q;
  reg running_q;
  reg [PH_W-1:0] phase_q;
  reg [LAYER_W-1:0] column_q;
  reg [LAYER_W-1:0] row_q;
  reg [LAYER_W-1:0] inner_q;
  reg [DRAIN_W-1:0] drain_q;
  reg [PRB_PHASE_W-1:0] grid_phase_q;
  reg recip_have_q;
  reg request_pending_q;
  reg [LDL_PIVOT_W-1:0] request_pivot_q;
  reg req_valid_q;
  reg [LDL_PIVOT_W-1:0] req_pivot_q;
  reg [FAC_WORD_IDX_W-1:0] out_count_q;
  reg out_read_q;
  reg [FAC_WORD_IDX_W-1:0] out_idx_q;
  reg [FAC_L_SLOT_W-1:0] part_count_q;
  reg [FAC_WORD_IDX_W-1:0] part_word_q;
  reg part_write_q;

  // PRB parameters
  reg [LDL_PIVOT_W-1:0] floor_q;
  reg signed [EXP_W-1:0] exp_q;
  reg [NUM_LAYERS-1:0] mask_q;
  reg incomplete_q;
  reg [PRB_W-1:0] prb_q;
  reg hbank_q;
  reg [NUM_LAYERS-1:0] floored_q;
  reg [LDL_BITLEN_W-1:0] bitlen_q[0:NUM_LAYERS-1];
  reg [FAC_DINV_MANT_W-1:0] recip_q;
  reg [FAC_WORD_W-1:0] dinv_word_q;
  reg [FAC_L_WORD_W-1:0] part_word_data_q;

  // Registered issue, which addresses the RAMs
  reg read_valid_a;
  reg read_dot_a;
  reg read_lmul_a;
  reg read_first_a;
  reg read_zero_a;
  reg read_last_a;
  reg [LAYER_W-1:0] read_row_a;
  reg [LAYER_W-1:0] read_inner_a;
  reg [LINK_PART_W-1:0] matrix_addr_a;
  reg [LANE_IDX_W-1:0] lane_a;
  reg [LDL_LOWER_W-1:0] w_raddr_a;
  reg [FAC_WORD_IDX_W-1:0] l_word_a;
  reg [FAC_L_SLOT_W-1:0] l_slot_a;

  // Issue decode
  wire [LAYER_W-1:0] slots_per_acc = (column_q == FIRST_LAYER) ? ONE_LAYER : column_q;
  wire issue_dot = running_q && (phase_q == PH_DOT);
  wire issue_lmul = running_q && (phase_q == PH_LMUL);
  wire issue = issue_dot || issue_lmul;
  wire issue_first = (inner_q == FIRST_LAYER);
  wire issue_last = (inner_q == slots_per_acc - 1'b1);
  wire [LAYER_W-1:0] w_column = issue_lmul ? column_q : inner_q;
  wire [LDL_LOWER_W-1:0] w_raddr = lower_base(
      w_column
  ) + {{LOWER_PAD_W{1'b0}}, row_q} - {{LOWER_PAD_W{1'b0}}, w_column} - 1'b1;
  wire [LDL_LOWER_W-1:0] l_index = lower_base(
      inner_q
  ) + {{LOWER_PAD_W{1'b0}}, column_q} - {{LOWER_PAD_W{1'b0}}, inner_q} - 1'b1;
  wire [FAC_WORD_IDX_W+FAC_L_SLOT_W-1:0] l_position = word_and_slot(l_index);
  wire [FAC_WORD_IDX_W-1:0] l_word = l_position[FAC_L_SLOT_W+:FAC_WORD_IDX_W];
  wire [FAC_L_SLOT_W-1:0] l_slot = l_position[FAC_L_SLOT_W-1:0];
  wire [LDL_UPPER_W-1:0] g_index = upper_base(
      column_q
  ) + {{UPPER_PAD_W{1'b0}}, row_q} - {{UPPER_PAD_W{1'b0}}, column_q};

  // RAM ports
  wire [LDL_LOAD_W-1:0] matrix_rdata;
  wire [W_ENTRY_W-1:0] w_rdata;
  wire [FAC_L_WORD_W-1:0] l_rdata;
  wire w_wen;
  wire [LDL_LOWER_W-1:0] w_waddr;
  wire [W_ENTRY_W-1:0] w_wdata;
  wire out_phase = running_q && (phase_q == PH_OUT);
  wire [FAC_WORD_IDX_W-1:0] l_raddr = out_phase ? out_count_q : l_word_a;

  esm_ram_1r1w #(
      .DEPTH(GRAM_CYCLES),
      .WIDTH(LDL_LOAD_W)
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
      .DEPTH(FAC_L_ENTRIES),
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
      .DEPTH(FAC_L_WORDS),
      .WIDTH(FAC_L_WORD_W)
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
      column_q    <= FIRST_LAYER;
      row_q       <= FIRST_LAYER;
      inner_q     <= FIRST_LAYER;
      drain_q     <= {DRAIN_W{1'b0}};
      out_count_q <= FIRST_WORD;
    end else if (reg_dp_clear) begin
      pending_q   <= 1'b0;
      running_q   <= 1'b0;
      phase_q     <= PH_DOT;
      column_q    <= FIRST_LAYER;
      row_q       <= FIRST_LAYER;
      inner_q     <= FIRST_LAYER;
      drain_q     <= {DRAIN_W{1'b0}};
      out_count_q <= FIRST_WORD;
    end else begin
      if (start) pending_q <= 1'b1;
      if (drain_q != {DRAIN_W{1'b0}}) drain_q <= drain_q - 1'b1;

      if (go) begin
        pending_q <= 1'b0;
        running_q <= 1'b1;
        phase_q   <= PH_DOT;
        column_q  <= FIRST_LAYER;
        row_q     <= FIRST_LAYER;
        inner_q   <= FIRST_LAYER;
      end else if (running_q) begin
        case (phase_q)
          PH_DOT: begin
            if (issue_last) begin
              inner_q <= FIRST_LAYER;
              if (row_q == LAST_LAYER) begin
                phase_q <= PH_WAIT;
                drain_q <= drain_cycles(column_q);
              end else begin
                row_q <= row_q + 1'b1;
              end
            end else begin
              inner_q <= inner_q + 1'b1;
            end
          end
          PH_WAIT: begin
            if (recip_have_q && drain_q == {DRAIN_W{1'b0}}) begin
              if (column_q == LAST_LAYER) begin
                phase_q     <= PH_OUT;
                out_count_q <= FIRST_WORD;
              end else begin
                phase_q <= PH_LMUL;
                row_q   <= column_q + 1'b1;
              end
            end
          end
          PH_LMUL: begin
            if (row_q == LAST_LAYER) begin
              phase_q  <= PH_DOT;
              column_q <= column_q + 1'b1;
              row_q    <= column_q + 1'b1;
              inner_q  <= FIRST_LAYER;
            end else begin
              row_q <= row_q + 1'b1;
            end
          end
          default: begin
            if (out_count_q == LAST_WORD) begin
              running_q <= 1'b0;
            end else begin
              out_count_q <= out_count_q + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Follow the grid phase, which is 0 in the cycle of go
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_phase_q <= {PRB_PHASE_W{1'b0}};
    end else if (reg_dp_clear) begin
      grid_phase_q <= {PRB_PHASE_W{1'b0}};
    end else if (go) begin
      grid_phase_q <= {{(PRB_PHASE_W - 1) {1'b0}}, 1'b1};
    end else if (grid_phase_q == GRID_LAST) begin
      grid_phase_q <= {PRB_PHASE_W{1'b0}};
    end else begin
      grid_phase_q <= grid_phase_q + 1'b1;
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
    read_zero_a   <= issue_dot && (column_q == FIRST_LAYER);
    read_last_a   <= issue_last;
    read_row_a    <= row_q;
    read_inner_a  <= w_column;
    matrix_addr_a <= g_index[LDL_UPPER_W-1:LANE_IDX_W];
    lane_a        <= g_index[LANE_IDX_W-1:0];
    w_raddr_a     <= w_raddr;
    l_word_a      <= l_word;
    l_slot_a      <= l_slot;
  end

  // Multiply and accumulate
  wire lmul_s8;
  wire signed [MANT_W-1:0] lval_re_s8;
  wire signed [MANT_W-1:0] lval_im_s8;
  wire acc_done_q;
  wire acc_pivot_q;
  wire [LAYER_W-1:0] acc_row_q;
  wire signed [LDL_ACC_W-1:0] acc_re_q;
  wire signed [LDL_ACC_W-1:0] acc_im_q;
  wire [NUM_LAYERS*LDL_BITLEN_W-1:0] bitlens;

  genvar pivot;
  generate
    for (pivot = 0; pivot < NUM_LAYERS; pivot = pivot + 1) begin : g_bitlen
      assign bitlens[pivot*LDL_BITLEN_W+:LDL_BITLEN_W] = bitlen_q[pivot];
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
  wire signed [LDL_ACC_W-1:0] w_re_sat = (acc_re_q > W_MAX) ? W_MAX : (acc_re_q < W_MIN) ? W_MIN : acc_re_q;
  wire signed [LDL_ACC_W-1:0] w_im_sat = (acc_im_q > W_MAX) ? W_MAX : (acc_im_q < W_MIN) ? W_MIN : acc_im_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w_wen = acc_done_q && !acc_pivot_q;
  assign w_waddr = lower_base(
      column_q
  ) + {{LOWER_PAD_W{1'b0}}, acc_row_q} - {{LOWER_PAD_W{1'b0}}, column_q} - 1'b1;
  assign w_wdata = {w_im_sat[LDL_ENTRY_W-1:0], w_re_sat[LDL_ENTRY_W-1:0]};

  // Clamp the pivot
  wire floor_valid;
  wire [LDL_PIVOT_W-1:0] floor_pivot;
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
      else if (phase_q == PH_WAIT && recip_have_q && drain_q == {DRAIN_W{1'b0}})
        recip_have_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (floor_valid) request_pivot_q <= floor_pivot;
  end

  // Register the request, which crosses the engine array to the reciprocal
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_pivot_q <= {LDL_PIVOT_W{1'b0}};
    end else if (reg_dp_clear) begin
      req_valid_q <= 1'b0;
      req_pivot_q <= {LDL_PIVOT_W{1'b0}};
    end else begin
      req_valid_q <= request_now;
      req_pivot_q <= request_now ? request_pivot_q : {LDL_PIVOT_W{1'b0}};
    end
  end

  // Keep the reciprocal, the bit length and the record entry
  wire signed [EXP_W+1:0] dinv_exp_full = -DINV_EXP_BIAS - {{(EXP_W + 2 - LDL_BITLEN_W) {1'b0}}, resp_bitlen} -
      {{2{exp_q[EXP_W-1]}}, exp_q};
  wire [EXP_W-1:0] dinv_exp = (dinv_exp_full > DINV_EXP_MAX) ? EXP_CODE_MAX :
      (dinv_exp_full < DINV_EXP_MIN) ? EXP_CODE_MIN : dinv_exp_full[EXP_W-1:0];

  always @(posedge clk) begin
    if (resp_valid) begin
      recip_q <= resp_recip;
      bitlen_q[column_q] <= resp_bitlen;
      dinv_word_q[column_q*FAC_DINV_ENTRY_W+:FAC_DINV_ENTRY_W] <=
          mask_q[column_q] ? {dinv_exp, resp_recip} : {FAC_DINV_ENTRY_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (go) begin
      floored_q <= {NUM_LAYERS{1'b0}};
    end else if (floor_valid && floor_flag) begin
      floored_q[column_q] <= 1'b1;
    end
  end

  // Collect L entries into record words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_count_q <= FIRST_SLOT;
      part_word_q  <= FIRST_WORD;
      part_write_q <= 1'b0;
    end else if (reg_dp_clear || go) begin
      part_count_q <= FIRST_SLOT;
      part_word_q  <= FIRST_WORD;
      part_write_q <= 1'b0;
    end else begin
      part_write_q <= lmul_s8 && (part_count_q == LAST_SLOT);
      if (part_write_q) part_word_q <= part_word_q + 1'b1;
      if (lmul_s8) part_count_q <= (part_count_q == LAST_SLOT) ? FIRST_SLOT : part_count_q + 1'b1;
    end
  end

  // A count past the last slot writes the last entry
  integer entry;

  always @(posedge clk) begin
    if (lmul_s8) begin
      for (entry = 0; entry < FAC_L_PER_WORD; entry = entry + 1) begin
        if ((part_count_q == entry[FAC_L_SLOT_W-1:0]) ||
            (entry == FAC_L_PER_WORD - 1 && part_count_q > LAST_SLOT)) begin
          part_word_data_q[entry*ENTRY_W+:ENTRY_W] <= {lval_im_s8, lval_re_s8};
        end
      end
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

  wire [(NUM_LAYERS-1)*FAC_COLEXP_W-1:0] column_exps;
  genvar column;
  generate
    for (column = 0; column < NUM_LAYERS - 1; column = column + 1) begin : g_colexp
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LDL_BITLEN_W-1:0] column_bitlen = bitlen_q[column];
      /* verilator lint_on UNUSEDSIGNAL */
      assign column_exps[column*FAC_COLEXP_W+:FAC_COLEXP_W] = {FAC_COLEXP_W{1'b0}} - (COLEXP_BASE +
          {{(FAC_COLEXP_W - LDL_BITLEN_W + 1) {1'b0}}, column_bitlen[LDL_BITLEN_W-1:1]});
    end
  endgenerate

  wire [FAC_WORD_W-1:0] meta_word = {
    {(FAC_WORD_W - FAC_INCOMPLETE_BIT - 1) {1'b0}},
    incomplete_q,
    1'b1,
    floored_q & mask_q,
    mask_q,
    exp_q,
    column_exps
  };
  wire [FAC_WORD_W-1:0] record_word = (out_idx_q == DINV_WORD) ? dinv_word_q :
      (out_idx_q == META_WORD) ? meta_word : {{(FAC_WORD_W - FAC_L_WORD_W) {1'b0}}, l_rdata};

  assign busy        = pending_q || running_q;
  assign req_valid   = req_valid_q;
  assign req_pivot   = req_pivot_q;
  assign out_valid   = out_read_q;
  assign out_idx     = out_read_q ? out_idx_q : FIRST_WORD;
  assign out_word    = out_read_q ? record_word : {FAC_WORD_W{1'b0}};
  assign out_prb     = out_read_q ? prb_q : {PRB_W{1'b0}};
  assign out_hbank   = out_read_q && hbank_q;
  assign out_floored = out_read_q && (out_idx_q == META_WORD) && (|(floored_q & mask_q));

endmodule
