// Free stand-ins for the SINR engines, code conversion and beat queue

// Outputs are left undriven and made free values in every cycle by the script
module esm_sinr_engine (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic job_valid,
    input logic job_close,
    input logic [8:0] job_prb,
    input logic job_cancel,
    input logic load_valid,
    input logic [3:0] load_idx,
    input logic [511:0] load_word,
    input logic take,
    input logic [3:0] sel_layer,
    output logic idle,
    output logic done,
    output logic res_close,
    output logic [8:0] res_prb,
    output logic [15:0] res_mask,
    output logic [15:0] res_floored,
    output logic [9:0] res_slot,
    output logic res_occasion,
    output logic [8:0] res_nprb,
    output logic [43:0] res_q
);
endmodule

module esm_sinr_log #(
    parameter SIDE_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic in_valid,
    input logic [43:0] in_q,
    input logic [SIDE_W-1:0] in_side,
    output logic out_valid,
    output logic [15:0] out_code,
    output logic [SIDE_W-1:0] out_side
);
endmodule

module esm_sinr_out #(
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic reg_dp_clear,
    input logic flush,
    input logic push,
    input logic [255:0] push_data,
    input logic [31:0] push_keep,
    input logic [36:0] push_user,
    input logic push_last,
    output logic [COUNT_W-1:0] level,
    output logic [255:0] m_sinr_tdata,
    output logic [31:0] m_sinr_tkeep,
    output logic [36:0] m_sinr_tuser,
    output logic m_sinr_tlast,
    output logic m_sinr_tvalid,
    input logic m_sinr_tready,
    output logic idle
);
endmodule
