// Antenna slice

module esm_slice (
    clk,
    rst_n,
    reg_dp_clear,
    reg_intake_stop,
    s_tdata,
    s_tuser,
    s_tvalid,
    reg_desc0,
    reg_desc1,
    reg_slice_gain0,
    reg_slice_gain1,
    reg_slice_mask0,
    reg_slice_mask1,
    sch_sym_valid,
    sch_sym_num,
    sch_sym_slot,
    sch_sym_cp,
    sch_sym_size,
    sch_sym_cadence,
    sch_sym_dbank,
    sch_sym_type,
    sch_re_valid,
    sch_re_tag,
    sch_re_ctl,
    sch_pf_valid,
    sch_pf_tag,
    mf_link,
    evt_misalign,
    evt_sat,
    evt_reset_discard,
    cal_run_active,
    cal_run_step,
    cal_run_buf,
    rb_req_valid,
    rb_req_kind,
    rb_req_bank,
    rb_req_prb,
    rb_req_words,
    rb_valid,
    rb_data,
    rb_exp,
    rb_ok,
    rb_pop,
    slice_dbank_busy
);

  // Shared include files declare more than this module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "esm_params.vh"
  `include "esm_tag.vh"
  `include "esm_link.vh"
  `include "esm_desc.vh"
  `include "esm_option.vh"
  `include "esm_build.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CAL_ENTRY_W = 5;

  input wire clk;
  input wire rst_n;
  input wire reg_dp_clear;
  input wire reg_intake_stop;

  // Antenna port
  input wire [CPLX_W-1:0] s_tdata;
  input wire [4:0] s_tuser;
  input wire s_tvalid;

  // Descriptor banks
  input wire [DESC_W-1:0] reg_desc0;
  input wire [DESC_W-1:0] reg_desc1;

  // Gain and mask fields of the slice's own antennas in each bank
  input wire [ANT_PER_SLICE*GAIN_W-1:0] reg_slice_gain0;
  input wire [ANT_PER_SLICE*GAIN_W-1:0] reg_slice_gain1;
  input wire [ANT_PER_SLICE-1:0] reg_slice_mask0;
  input wire [ANT_PER_SLICE-1:0] reg_slice_mask1;

  // Symbol windows
  input wire sch_sym_valid;
  input wire [SYM_W-1:0] sch_sym_num;
  input wire [SLOT_W-1:0] sch_sym_slot;
  input wire [CP_W-1:0] sch_sym_cp;
  input wire [FFT_SIZE_W-1:0] sch_sym_size;
  input wire [CADENCE_W-1:0] sch_sym_cadence;
  input wire sch_sym_dbank;
  input wire [SYMT_W-1:0] sch_sym_type;

  // RE issue and prefetch
  input wire sch_re_valid;
  input wire [TAG_W-1:0] sch_re_tag;
  input wire [RECTL_W-1:0] sch_re_ctl;
  input wire sch_pf_valid;
  input wire [TAG_W-1:0] sch_pf_tag;

  // Link to the combining network
  output wire [LINK_W-1:0] mf_link;

  // Events
  output wire evt_misalign;
  output wire [ANT_PER_SLICE-1:0] evt_sat;
  output wire evt_reset_discard;

  // Calibration run
  input wire cal_run_active;
  input wire [CAL_STEP_W-1:0] cal_run_step;
  input wire cal_run_buf;

  // Readback bus
  input wire rb_req_valid;
  input wire [RB_KIND_W-1:0] rb_req_kind;
  input wire rb_req_bank;
  input wire [PRB_W-1:0] rb_req_prb;
  input wire [RB_WORDS_W-1:0] rb_req_words;
  output wire rb_valid;
  output wire [RB_DATA_W-1:0] rb_data;
  output wire [EXP_W-1:0] rb_exp;
  output wire rb_ok;
  input wire rb_pop;

  // Descriptor banks in use
  output wire [1:0] slice_dbank_busy;

  // Ingest to FFT
  wire                       ing_valid;
  wire [         CPLX_W-1:0] ing_data;
  wire                       ing_first;
  wire                       ing_last;
  wire                       ing_abort;
  wire [     FFT_SIZE_W-1:0] ing_size;
  wire [          SYM_W-1:0] ing_sym;
  wire [         SLOT_W-1:0] ing_slot;

  // Reorder RAM port
  wire                       dmp_rd_en;
  wire [          BIN_W-1:0] dmp_rd_bin;
  wire [4*2*FFT_STORE_W-1:0] fft_rd_data;
  wire [    4*FFT_EXP_W-1:0] fft_rd_exp;
  wire [          SYM_W-1:0] fft_rd_sym;
  wire [         SLOT_W-1:0] fft_rd_slot;
  wire                       fft_rd_ok;

  // Demapper outputs
  wire                       dmp_pilot_valid;
  wire [       4*CPLX_W-1:0] dmp_pilot_y;
  wire [    4*FFT_EXP_W-1:0] dmp_pilot_exp;
  wire                       dmp_pilot_ok;
  wire [          TAG_W-1:0] dmp_pilot_tag;
  wire [        RECTL_W-1:0] dmp_pilot_ctl;
  wire                       dmp_data_valid;
  wire [       4*CPLX_W-1:0] dmp_data_y;
  wire [    4*FFT_EXP_W-1:0] dmp_data_exp;
  wire                       dmp_data_ok;
  wire [          TAG_W-1:0] dmp_data_tag;
  wire [        RECTL_W-1:0] dmp_data_ctl;

  // Estimator to matched filter
  wire                       che_h_valid;
  wire [                2:0] che_h_idx;
  wire [       8*CPLX_W-1:0] che_h_word;
  wire [          EXP_W-1:0] che_h_exp;
  wire [          TAG_W-1:0] che_h_tag;
  wire [         MANT_W-1:0] che_h_noise_mant;
  wire [          EXP_W-1:0] che_h_noise_exp;
  wire [    NOISE_CNT_W-1:0] che_h_noise_cnt;
  wire                       mf_h_rd_en;
  wire                       mf_h_rd_bank;
  wire [          PRB_W-1:0] mf_h_rd_prb;
  wire                       che_hrd_valid;
  wire [                2:0] che_hrd_idx;
  wire [       8*CPLX_W-1:0] che_hrd_word;
  wire [          EXP_W-1:0] che_hrd_exp;

  // Readback ports of the estimator and the accumulator
  wire                       rbs_hrd_valid;
  wire                       rbs_hrd_bank;
  wire [          PRB_W-1:0] rbs_hrd_prb;
  wire [                2:0] rbs_hrd_word;
  wire                       che_rbrd_grant;
  wire                       che_rbrd_valid;
  wire [       8*CPLX_W-1:0] che_rbrd_word;
  wire [          EXP_W-1:0] che_rbrd_exp;
  wire                       rbs_crd_valid;
  wire                       rbs_crd_buf;
  wire [    CAL_ENTRY_W-1:0] rbs_crd_entry;
  wire                       cac_rd_grant;
  wire                       cac_rd_valid;
  wire [      RB_DATA_W-1:0] cac_rd_data;
  wire [          EXP_W-1:0] cac_rd_exp;
  wire                       cac_rd_ok;

  // Ingest
  esm_ingest u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_dp_clear     (reg_dp_clear),
      .reg_intake_stop  (reg_intake_stop),
      .reg_slice_gain0  (reg_slice_gain0),
      .reg_slice_gain1  (reg_slice_gain1),
      .reg_slice_mask0  (reg_slice_mask0),
      .reg_slice_mask1  (reg_slice_mask1),
      .s_tdata          (s_tdata),
      .s_tuser          (s_tuser),
      .s_tvalid         (s_tvalid),
      .sch_sym_valid    (sch_sym_valid),
      .sch_sym_num      (sch_sym_num),
      .sch_sym_slot     (sch_sym_slot),
      .sch_sym_cp       (sch_sym_cp),
      .sch_sym_size     (sch_sym_size),
      .sch_sym_cadence  (sch_sym_cadence),
      .sch_sym_dbank    (sch_sym_dbank),
      .sch_sym_type     (sch_sym_type),
      .ing_valid        (ing_valid),
      .ing_data         (ing_data),
      .ing_first        (ing_first),
      .ing_last         (ing_last),
      .ing_abort        (ing_abort),
      .ing_size         (ing_size),
      .ing_sym          (ing_sym),
      .ing_slot         (ing_slot),
      .evt_misalign     (evt_misalign),
      .evt_sat          (evt_sat),
      .evt_reset_discard(evt_reset_discard)
  );

  // FFT
  esm_fft u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_dp_clear(reg_dp_clear),
      .ing_valid   (ing_valid),
      .ing_data    (ing_data),
      .ing_first   (ing_first),
      .ing_last    (ing_last),
      .ing_abort   (ing_abort),
      .ing_size    (ing_size),
      .ing_sym     (ing_sym),
      .ing_slot    (ing_slot),
      .dmp_rd_en   (dmp_rd_en),
      .dmp_rd_bin  (dmp_rd_bin),
      .fft_rd_data (fft_rd_data),
      .fft_rd_exp  (fft_rd_exp),
      .fft_rd_sym  (fft_rd_sym),
      .fft_rd_slot (fft_rd_slot),
      .fft_rd_ok   (fft_rd_ok)
  );

  // RE demapper
  esm_demap u_demap (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_dp_clear   (reg_dp_clear),
      .sch_re_valid   (sch_re_valid),
      .sch_re_tag     (sch_re_tag),
      .sch_re_ctl     (sch_re_ctl),
      .dmp_rd_en      (dmp_rd_en),
      .dmp_rd_bin     (dmp_rd_bin),
      .fft_rd_data    (fft_rd_data),
      .fft_rd_exp     (fft_rd_exp),
      .fft_rd_sym     (fft_rd_sym),
      .fft_rd_slot    (fft_rd_slot),
      .fft_rd_ok      (fft_rd_ok),
      .dmp_pilot_valid(dmp_pilot_valid),
      .dmp_pilot_y    (dmp_pilot_y),
      .dmp_pilot_exp  (dmp_pilot_exp),
      .dmp_pilot_ok   (dmp_pilot_ok),
      .dmp_pilot_tag  (dmp_pilot_tag),
      .dmp_pilot_ctl  (dmp_pilot_ctl),
      .dmp_data_valid (dmp_data_valid),
      .dmp_data_y     (dmp_data_y),
      .dmp_data_exp   (dmp_data_exp),
      .dmp_data_ok    (dmp_data_ok),
      .dmp_data_tag   (dmp_data_tag),
      .dmp_data_ctl   (dmp_data_ctl)
  );

  // Channel estimator
  esm_chest u_chest (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_dp_clear    (reg_dp_clear),
      .reg_desc0       (reg_desc0),
      .reg_desc1       (reg_desc1),
      .reg_slice_mask0 (reg_slice_mask0),
      .reg_slice_mask1 (reg_slice_mask1),
      .dmp_pilot_valid (dmp_pilot_valid),
      .dmp_pilot_y     (dmp_pilot_y),
      .dmp_pilot_exp   (dmp_pilot_exp),
      .dmp_pilot_ok    (dmp_pilot_ok),
      .dmp_pilot_tag   (dmp_pilot_tag),
      .dmp_pilot_ctl   (dmp_pilot_ctl),
      .che_h_valid     (che_h_valid),
      .che_h_idx       (che_h_idx),
      .che_h_word      (che_h_word),
      .che_h_exp       (che_h_exp),
      .che_h_tag       (che_h_tag),
      .che_h_noise_mant(che_h_noise_mant),
      .che_h_noise_exp (che_h_noise_exp),
      .che_h_noise_cnt (che_h_noise_cnt),
      .mf_h_rd_en      (mf_h_rd_en),
      .mf_h_rd_bank    (mf_h_rd_bank),
      .mf_h_rd_prb     (mf_h_rd_prb),
      .che_hrd_valid   (che_hrd_valid),
      .che_hrd_idx     (che_hrd_idx),
      .che_hrd_word    (che_hrd_word),
      .che_hrd_exp     (che_hrd_exp),
      .rbs_hrd_valid   (rbs_hrd_valid),
      .rbs_hrd_bank    (rbs_hrd_bank),
      .rbs_hrd_prb     (rbs_hrd_prb),
      .rbs_hrd_word    (rbs_hrd_word),
      .che_rbrd_grant  (che_rbrd_grant),
      .che_rbrd_valid  (che_rbrd_valid),
      .che_rbrd_word   (che_rbrd_word),
      .che_rbrd_exp    (che_rbrd_exp)
  );

  // Calibration accumulator
  generate
    if (OPT_CAL != 0) begin : g_calacc
      esm_calacc u_calacc (
          .clk            (clk),
          .rst_n          (rst_n),
          .reg_dp_clear   (reg_dp_clear),
          .reg_desc0      (reg_desc0),
          .reg_desc1      (reg_desc1),
          .dmp_pilot_valid(dmp_pilot_valid),
          .dmp_pilot_y    (dmp_pilot_y),
          .dmp_pilot_exp  (dmp_pilot_exp),
          .dmp_pilot_ok   (dmp_pilot_ok),
          .dmp_pilot_tag  (dmp_pilot_tag),
          .dmp_pilot_ctl  (dmp_pilot_ctl),
          .cal_run_active (cal_run_active),
          .cal_run_step   (cal_run_step),
          .cal_run_buf    (cal_run_buf),
          .rbs_crd_valid  (rbs_crd_valid),
          .rbs_crd_buf    (rbs_crd_buf),
          .rbs_crd_entry  (rbs_crd_entry),
          .cac_rd_grant   (cac_rd_grant),
          .cac_rd_valid   (cac_rd_valid),
          .cac_rd_data    (cac_rd_data),
          .cac_rd_exp     (cac_rd_exp),
          .cac_rd_ok      (cac_rd_ok)
      );
    end else begin : g_no_calacc
      /* verilator lint_off UNUSEDSIGNAL */
      // Without calibration the run position and the accumulator requests go nowhere
      wire unused_cal = cal_run_active ^ (^cal_run_step) ^ cal_run_buf ^ rbs_crd_valid ^ rbs_crd_buf ^
          (^rbs_crd_entry);
      /* verilator lint_on UNUSEDSIGNAL */

      assign cac_rd_grant = 1'b0;
      assign cac_rd_valid = 1'b0;
      assign cac_rd_data  = {RB_DATA_W{1'b0}};
      assign cac_rd_exp   = {EXP_W{1'b0}};
      assign cac_rd_ok    = 1'b0;
    end
  endgenerate

  // Readback FIFO and sequencer
  generate
    if (OPT_CAL != 0 || OPT_EXPORT != 0) begin : g_rbslice
      esm_rbslice #(
          .HAS_CAL(OPT_CAL)
      ) u_rbslice (
          .clk           (clk),
          .rst_n         (rst_n),
          .reg_dp_clear  (reg_dp_clear),
          .rb_req_valid  (rb_req_valid),
          .rb_req_kind   (rb_req_kind),
          .rb_req_bank   (rb_req_bank),
          .rb_req_prb    (rb_req_prb),
          .rb_req_words  (rb_req_words),
          .rbs_hrd_valid (rbs_hrd_valid),
          .rbs_hrd_bank  (rbs_hrd_bank),
          .rbs_hrd_prb   (rbs_hrd_prb),
          .rbs_hrd_word  (rbs_hrd_word),
          .che_rbrd_grant(che_rbrd_grant),
          .che_rbrd_valid(che_rbrd_valid),
          .che_rbrd_word (che_rbrd_word),
          .che_rbrd_exp  (che_rbrd_exp),
          .rbs_crd_valid (rbs_crd_valid),
          .rbs_crd_buf   (rbs_crd_buf),
          .rbs_crd_entry (rbs_crd_entry),
          .cac_rd_grant  (cac_rd_grant),
          .cac_rd_valid  (cac_rd_valid),
          .cac_rd_data   (cac_rd_data),
          .cac_rd_exp    (cac_rd_exp),
          .cac_rd_ok     (cac_rd_ok),
          .rb_valid      (rb_valid),
          .rb_data       (rb_data),
          .rb_exp        (rb_exp),
          .rb_ok         (rb_ok),
          .rb_pop        (rb_pop)
      );
    end else begin : g_no_rbslice
      /* verilator lint_off UNUSEDSIGNAL */
      // Without a readback client the requests and the read ports go nowhere
      wire unused_rb = rb_req_valid ^ (^rb_req_kind) ^ rb_req_bank ^ (^rb_req_prb) ^ (^rb_req_words) ^
          rb_pop ^ che_rbrd_grant ^ che_rbrd_valid ^ (^che_rbrd_word) ^ (^che_rbrd_exp) ^
          cac_rd_grant ^ cac_rd_valid ^ (^cac_rd_data) ^ (^cac_rd_exp) ^ cac_rd_ok;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rbs_hrd_valid = 1'b0;
      assign rbs_hrd_bank  = 1'b0;
      assign rbs_hrd_prb   = {PRB_W{1'b0}};
      assign rbs_hrd_word  = 3'd0;
      assign rbs_crd_valid = 1'b0;
      assign rbs_crd_buf   = 1'b0;
      assign rbs_crd_entry = {CAL_ENTRY_W{1'b0}};
      assign rb_valid      = 1'b0;
      assign rb_data       = {RB_DATA_W{1'b0}};
      assign rb_exp        = {EXP_W{1'b0}};
      assign rb_ok         = 1'b0;
    end
  endgenerate

  // Descriptor bank use
  esm_slice_bank u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_dp_clear    (reg_dp_clear),
      .sch_sym_valid   (sch_sym_valid),
      .sch_sym_dbank   (sch_sym_dbank),
      .sch_re_valid    (sch_re_valid),
      .sch_re_tag      (sch_re_tag),
      .dmp_pilot_valid (dmp_pilot_valid),
      .dmp_pilot_tag   (dmp_pilot_tag),
      .che_h_valid     (che_h_valid),
      .che_h_tag       (che_h_tag),
      .slice_dbank_busy(slice_dbank_busy)
  );

  // Matched filter
  esm_mf u_mf (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_dp_clear    (reg_dp_clear),
      .dmp_data_valid  (dmp_data_valid),
      .dmp_data_y      (dmp_data_y),
      .dmp_data_exp    (dmp_data_exp),
      .dmp_data_ok     (dmp_data_ok),
      .dmp_data_tag    (dmp_data_tag),
      .dmp_data_ctl    (dmp_data_ctl),
      .che_h_valid     (che_h_valid),
      .che_h_idx       (che_h_idx),
      .che_h_word      (che_h_word),
      .che_h_exp       (che_h_exp),
      .che_h_tag       (che_h_tag),
      .che_h_noise_mant(che_h_noise_mant),
      .che_h_noise_exp (che_h_noise_exp),
      .che_h_noise_cnt (che_h_noise_cnt),
      .sch_pf_valid    (sch_pf_valid),
      .sch_pf_tag      (sch_pf_tag),
      .mf_h_rd_en      (mf_h_rd_en),
      .mf_h_rd_bank    (mf_h_rd_bank),
      .mf_h_rd_prb     (mf_h_rd_prb),
      .che_hrd_valid   (che_hrd_valid),
      .che_hrd_idx     (che_hrd_idx),
      .che_hrd_word    (che_hrd_word),
      .che_hrd_exp     (che_hrd_exp),
      .mf_link         (mf_link)
  );

endmodule
