// Fulton-DSP receiver slice. Four ADC tributaries go through the front end,
// dispersion compensation, timing recovery, the 2x2 equalizer, frequency
// derotation, frame synchronization, carrier recovery and the demapper, one
// block per cycle with no back-pressure. Control owns the registers, commits,
// interrupts and the datapath soft reset. The performance monitor watches the
// carrier recovery output beside the demapper.
module fd_slice
  import fd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // ADC blocks
    input  logic                    adc_valid,
    input  adc_vec_t                adc_xi,
    input  adc_vec_t                adc_xq,
    input  adc_vec_t                adc_yi,
    input  adc_vec_t                adc_yq,
    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic       [      11:0] apb_paddr,
    input  logic       [      31:0] apb_pwdata,
    input  logic       [       3:0] apb_pstrb,
    input  logic       [       2:0] apb_pprot,
    output logic                    apb_pready,
    output logic       [      31:0] apb_prdata,
    output logic                    apb_pslverr,
    // FEC words
    output logic                    fec_valid,
    output llr_block_t              fec_llr,
    output logic       [ LANES-1:0] fec_lane_mask,
    output logic                    fec_frame_start,
    output logic       [LANE_W-1:0] fec_start_lane,
    output logic                    fec_damaged,
    output logic                    irq
);

  // Reset synchronizers
  logic ctrl_rst_n;
  logic datapath_arst_n;
  logic datapath_rst_n;
  logic ctrl_soft_reset;

  // Control reset
  fd_reset_sync u_ctrl_reset_sync (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (ctrl_rst_n)
  );

  // The soft reset bit is a flop, so gating the pin with it cannot glitch.
  assign datapath_arst_n = rst_n & ~ctrl_soft_reset;

  // Datapath reset
  fd_reset_sync u_datapath_reset_sync (
      .clk   (clk),
      .arst_n(datapath_arst_n),
      .rst_n (datapath_rst_n)
  );

  // Configuration and status
  fe_cfg_t ctrl_fe_cfg;
  cdc_cfg_t ctrl_cdc_cfg;
  tr_cfg_t ctrl_tr_cfg;
  eq_cfg_t ctrl_eq_cfg;
  foe_cfg_t ctrl_foe_cfg;
  fs_cfg_t ctrl_fs_cfg;
  frame_cfg_t ctrl_frame_cfg;
  logic ctrl_foe_copied;
  logic ctrl_fe_commit;
  logic ctrl_cdc_prepare;

  // Front end outputs
  fe_status_t fe_ctrl_status;
  logic fe_ctrl_marked;
  cdc_status_t cdc_ctrl_status;
  tr_status_t tr_ctrl_status;
  eq_status_t eq_ctrl_status;
  foe_status_t foe_ctrl_status;
  logic foe_ctrl_search_busy;
  fs_status_t fs_ctrl_status;
  cpr_status_t cpr_ctrl_status;
  pilot_refs_t cpr_pm_pilots;
  dm_status_t dm_ctrl_status;
  logic [NCO_W-1:0] foe_pm_integrator;

  // Performance monitor registers
  logic ctrl_pm_los;
  logic ctrl_pm_write;
  logic [11:0] ctrl_pm_addr;
  logic [31:0] ctrl_pm_wdata;
  logic [3:0] ctrl_pm_wstrb;
  logic ctrl_pm_read;
  logic [31:0] pm_ctrl_read_word;
  logic pm_ctrl_read_hit;
  logic pm_ctrl_read_only;
  logic pm_ctrl_read_wait;
  logic pm_ctrl_read_refused;
  logic pm_ctrl_data_valid;
  logic [31:0] pm_ctrl_data;

  // Unit boundaries
  logic fe_cdc_valid;
  sample_block_t fe_cdc_block;
  block_tag_t fe_cdc_tag;

  // Compensator outputs
  logic cdc_tr_valid;
  sample_block_t cdc_tr_block;
  block_tag_t cdc_tr_tag;
  tone_fb_t cdc_tr_tone;

  // Timing outputs
  logic tr_eq_valid;
  sample_block_t tr_eq_block;
  block_tag_t tr_eq_tag;
  centre_shift_t tr_eq_centre;

  // Equalizer outputs
  logic eq_foe_valid;
  symbol_block_t eq_foe_block;
  block_tag_t eq_foe_tag;
  centroid_fb_t eq_tr_centroid;

  // Estimator outputs
  logic foe_fs_valid;
  symbol_block_t foe_fs_block;
  block_tag_t foe_fs_tag;
  nco_tag_t foe_fs_nco;

  // Frame synchronizer outputs
  logic fs_cpr_valid;
  symbol_block_t fs_cpr_block;
  block_tag_t fs_cpr_tag;
  nco_tag_t fs_cpr_nco;
  frame_tag_t fs_cpr_frame;

  // Carrier outputs
  logic cpr_dm_valid;
  symbol_block_t cpr_dm_block;
  block_tag_t cpr_dm_tag;
  frame_tag_t cpr_dm_frame;
  error_fb_t cpr_eq_error;
  freq_fb_t cpr_foe_freq;

  // Control unit
  fd_ctrl u_ctrl (
      .clk                 (clk),
      .rst_n               (ctrl_rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .ctrl_soft_reset     (ctrl_soft_reset),
      .ctrl_fe_cfg         (ctrl_fe_cfg),
      .ctrl_cdc_cfg        (ctrl_cdc_cfg),
      .ctrl_tr_cfg         (ctrl_tr_cfg),
      .ctrl_eq_cfg         (ctrl_eq_cfg),
      .ctrl_foe_cfg        (ctrl_foe_cfg),
      .ctrl_fs_cfg         (ctrl_fs_cfg),
      .ctrl_frame_cfg      (ctrl_frame_cfg),
      .ctrl_foe_copied     (ctrl_foe_copied),
      .ctrl_fe_commit      (ctrl_fe_commit),
      .ctrl_cdc_prepare    (ctrl_cdc_prepare),
      .ctrl_pm_los         (ctrl_pm_los),
      .ctrl_pm_write       (ctrl_pm_write),
      .ctrl_pm_addr        (ctrl_pm_addr),
      .ctrl_pm_wdata       (ctrl_pm_wdata),
      .ctrl_pm_wstrb       (ctrl_pm_wstrb),
      .ctrl_pm_read        (ctrl_pm_read),
      .pm_ctrl_read_word   (pm_ctrl_read_word),
      .pm_ctrl_read_hit    (pm_ctrl_read_hit),
      .pm_ctrl_read_only   (pm_ctrl_read_only),
      .pm_ctrl_read_wait   (pm_ctrl_read_wait),
      .pm_ctrl_read_refused(pm_ctrl_read_refused),
      .pm_ctrl_data_valid  (pm_ctrl_data_valid),
      .pm_ctrl_data        (pm_ctrl_data),
      .fe_ctrl_status      (fe_ctrl_status),
      .fe_ctrl_marked      (fe_ctrl_marked),
      .cdc_ctrl_status     (cdc_ctrl_status),
      .tr_ctrl_status      (tr_ctrl_status),
      .eq_ctrl_status      (eq_ctrl_status),
      .foe_ctrl_status     (foe_ctrl_status),
      .foe_ctrl_search_busy(foe_ctrl_search_busy),
      .fs_ctrl_status      (fs_ctrl_status),
      .cpr_ctrl_status     (cpr_ctrl_status),
      .dm_ctrl_status      (dm_ctrl_status)
  );

  // Front end
  fd_frontend u_frontend (
      .clk           (clk),
      .rst_n         (datapath_rst_n),
      .adc_fe_valid  (adc_valid),
      .adc_fe_xi     (adc_xi),
      .adc_fe_xq     (adc_xq),
      .adc_fe_yi     (adc_yi),
      .adc_fe_yq     (adc_yq),
      .ctrl_fe_cfg   (ctrl_fe_cfg),
      .ctrl_fe_commit(ctrl_fe_commit),
      .fe_cdc_valid  (fe_cdc_valid),
      .fe_cdc_block  (fe_cdc_block),
      .fe_cdc_tag    (fe_cdc_tag),
      .fe_ctrl_status(fe_ctrl_status),
      .fe_ctrl_marked(fe_ctrl_marked)
  );

  // Dispersion compensation
  fd_cdc u_cdc (
      .clk             (clk),
      .rst_n           (datapath_rst_n),
      .fe_cdc_valid    (fe_cdc_valid),
      .fe_cdc_block    (fe_cdc_block),
      .fe_cdc_tag      (fe_cdc_tag),
      .ctrl_cdc_cfg    (ctrl_cdc_cfg),
      .ctrl_cdc_prepare(ctrl_cdc_prepare),
      .cdc_tr_valid    (cdc_tr_valid),
      .cdc_tr_block    (cdc_tr_block),
      .cdc_tr_tag      (cdc_tr_tag),
      .cdc_tr_tone     (cdc_tr_tone),
      .cdc_ctrl_status (cdc_ctrl_status)
  );

  // Timing recovery
  fd_timing u_timing (
      .clk           (clk),
      .rst_n         (datapath_rst_n),
      .cdc_tr_valid  (cdc_tr_valid),
      .cdc_tr_block  (cdc_tr_block),
      .cdc_tr_tag    (cdc_tr_tag),
      .cdc_tr_tone   (cdc_tr_tone),
      .eq_tr_centroid(eq_tr_centroid),
      .ctrl_tr_cfg   (ctrl_tr_cfg),
      .tr_eq_valid   (tr_eq_valid),
      .tr_eq_block   (tr_eq_block),
      .tr_eq_tag     (tr_eq_tag),
      .tr_eq_centre  (tr_eq_centre),
      .tr_ctrl_status(tr_ctrl_status)
  );

  // Equalizer unit
  fd_equalizer u_equalizer (
      .clk           (clk),
      .rst_n         (datapath_rst_n),
      .tr_eq_valid   (tr_eq_valid),
      .tr_eq_block   (tr_eq_block),
      .tr_eq_tag     (tr_eq_tag),
      .tr_eq_centre  (tr_eq_centre),
      .cpr_eq_error  (cpr_eq_error),
      .ctrl_eq_cfg   (ctrl_eq_cfg),
      .eq_foe_valid  (eq_foe_valid),
      .eq_foe_block  (eq_foe_block),
      .eq_foe_tag    (eq_foe_tag),
      .eq_tr_centroid(eq_tr_centroid),
      .eq_ctrl_status(eq_ctrl_status)
  );

  // Frequency offset
  fd_freq u_freq (
      .clk                 (clk),
      .rst_n               (datapath_rst_n),
      .eq_foe_valid        (eq_foe_valid),
      .eq_foe_block        (eq_foe_block),
      .eq_foe_tag          (eq_foe_tag),
      .cpr_foe_freq        (cpr_foe_freq),
      .ctrl_foe_cfg        (ctrl_foe_cfg),
      .ctrl_foe_copied     (ctrl_foe_copied),
      .ctrl_foe_format     (ctrl_frame_cfg.format),
      .foe_fs_valid        (foe_fs_valid),
      .foe_fs_block        (foe_fs_block),
      .foe_fs_tag          (foe_fs_tag),
      .foe_fs_nco          (foe_fs_nco),
      .foe_ctrl_status     (foe_ctrl_status),
      .foe_pm_integrator   (foe_pm_integrator),
      .foe_ctrl_search_busy(foe_ctrl_search_busy)
  );

  // Frame synchronization
  fd_framesync u_framesync (
      .clk              (clk),
      .rst_n            (datapath_rst_n),
      .foe_fs_valid     (foe_fs_valid),
      .foe_fs_block     (foe_fs_block),
      .foe_fs_tag       (foe_fs_tag),
      .foe_fs_nco       (foe_fs_nco),
      .ctrl_fs_cfg      (ctrl_fs_cfg),
      .ctrl_fs_frame_cfg(ctrl_frame_cfg),
      .fs_cpr_valid     (fs_cpr_valid),
      .fs_cpr_block     (fs_cpr_block),
      .fs_cpr_tag       (fs_cpr_tag),
      .fs_cpr_nco       (fs_cpr_nco),
      .fs_cpr_frame     (fs_cpr_frame),
      .fs_ctrl_status   (fs_ctrl_status)
  );

  // Carrier recovery
  fd_carrier u_carrier (
      .clk               (clk),
      .rst_n             (datapath_rst_n),
      .fs_cpr_valid      (fs_cpr_valid),
      .fs_cpr_block      (fs_cpr_block),
      .fs_cpr_tag        (fs_cpr_tag),
      .fs_cpr_nco        (fs_cpr_nco),
      .fs_cpr_frame      (fs_cpr_frame),
      .ctrl_cpr_frame_cfg(ctrl_frame_cfg),
      .cpr_dm_valid      (cpr_dm_valid),
      .cpr_dm_block      (cpr_dm_block),
      .cpr_dm_tag        (cpr_dm_tag),
      .cpr_dm_frame      (cpr_dm_frame),
      .cpr_eq_error      (cpr_eq_error),
      .cpr_foe_freq      (cpr_foe_freq),
      .cpr_ctrl_status   (cpr_ctrl_status),
      .cpr_pm_pilots     (cpr_pm_pilots)
  );

  // Demapper unit
  fd_demapper u_demapper (
      .clk               (clk),
      .rst_n             (datapath_rst_n),
      .cpr_dm_valid      (cpr_dm_valid),
      .cpr_dm_block      (cpr_dm_block),
      .cpr_dm_tag        (cpr_dm_tag),
      .cpr_dm_frame      (cpr_dm_frame),
      .ctrl_dm_frame_cfg (ctrl_frame_cfg),
      .dm_fec_valid      (fec_valid),
      .dm_fec_llr        (fec_llr),
      .dm_fec_lane_mask  (fec_lane_mask),
      .dm_fec_frame_start(fec_frame_start),
      .dm_fec_start_lane (fec_start_lane),
      .dm_fec_damaged    (fec_damaged),
      .dm_ctrl_status    (dm_ctrl_status)
  );

  // Performance monitor
  fd_perfmon u_perfmon (
      .clk                 (clk),
      .rst_n               (ctrl_rst_n),
      .datapath_rst_n      (datapath_rst_n),
      .cpr_pm_valid        (cpr_dm_valid),
      .cpr_pm_block        (cpr_dm_block),
      .cpr_pm_tag          (cpr_dm_tag),
      .cpr_pm_frame        (cpr_dm_frame),
      .cpr_pm_status       (cpr_ctrl_status),
      .cpr_pm_pilots       (cpr_pm_pilots),
      .foe_pm_status       (foe_ctrl_status),
      .cdc_pm_status       (cdc_ctrl_status),
      .foe_pm_integrator   (foe_pm_integrator),
      .ctrl_pm_cdc_beta    (ctrl_cdc_cfg.beta),
      .ctrl_pm_soft_reset  (ctrl_soft_reset),
      .ctrl_pm_los         (ctrl_pm_los),
      .ctrl_pm_write       (ctrl_pm_write),
      .ctrl_pm_addr        (ctrl_pm_addr),
      .ctrl_pm_wdata       (ctrl_pm_wdata),
      .ctrl_pm_wstrb       (ctrl_pm_wstrb),
      .ctrl_pm_read        (ctrl_pm_read),
      .pm_ctrl_read_word   (pm_ctrl_read_word),
      .pm_ctrl_read_hit    (pm_ctrl_read_hit),
      .pm_ctrl_read_only   (pm_ctrl_read_only),
      .pm_ctrl_read_wait   (pm_ctrl_read_wait),
      .pm_ctrl_read_refused(pm_ctrl_read_refused),
      .pm_ctrl_data_valid  (pm_ctrl_data_valid),
      .pm_ctrl_data        (pm_ctrl_data)
  );

endmodule
