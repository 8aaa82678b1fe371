// Gate-level stand-in for the slice in tb_top. It carries the RTL ports and
// gives the unit boundaries that the testbench compares their RTL types,
// read from the same nets of the hierarchical netlist.
module fd_slice
  import fd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    adc_valid,
    input  adc_vec_t                adc_xi,
    input  adc_vec_t                adc_xq,
    input  adc_vec_t                adc_yi,
    input  adc_vec_t                adc_yq,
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
    output logic                    fec_valid,
    output llr_block_t              fec_llr,
    output logic       [ LANES-1:0] fec_lane_mask,
    output logic                    fec_frame_start,
    output logic       [LANE_W-1:0] fec_start_lane,
    output logic                    fec_damaged,
    output logic                    irq
);

  fd_slice_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_valid      (adc_valid),
      .adc_xi         (adc_xi),
      .adc_xq         (adc_xq),
      .adc_yi         (adc_yi),
      .adc_yq         (adc_yq),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .fec_valid      (fec_valid),
      .fec_llr        (fec_llr),
      .fec_lane_mask  (fec_lane_mask),
      .fec_frame_start(fec_frame_start),
      .fec_start_lane (fec_start_lane),
      .fec_damaged    (fec_damaged),
      .irq            (irq)
  );

  // Control and status
  logic ctrl_cdc_prepare;
  fe_status_t fe_ctrl_status;
  cdc_status_t cdc_ctrl_status;
  foe_status_t foe_ctrl_status;
  logic foe_ctrl_search_busy;
  fs_status_t fs_ctrl_status;
  cpr_status_t cpr_ctrl_status;
  dm_status_t dm_ctrl_status;

  assign ctrl_cdc_prepare = u_netlist.ctrl_cdc_prepare;
  assign fe_ctrl_status = u_netlist.fe_ctrl_status;
  assign cdc_ctrl_status = u_netlist.cdc_ctrl_status;
  assign foe_ctrl_status = u_netlist.foe_ctrl_status;
  assign foe_ctrl_search_busy = u_netlist.foe_ctrl_search_busy;
  assign fs_ctrl_status = u_netlist.fs_ctrl_status;
  assign cpr_ctrl_status = u_netlist.cpr_ctrl_status;
  assign dm_ctrl_status = u_netlist.dm_ctrl_status;

  // Front end
  logic fe_cdc_valid;
  sample_block_t fe_cdc_block;
  block_tag_t fe_cdc_tag;

  assign fe_cdc_valid = u_netlist.fe_cdc_valid;
  assign fe_cdc_block = u_netlist.fe_cdc_block;
  assign fe_cdc_tag   = u_netlist.fe_cdc_tag;

  // Compensator
  logic cdc_tr_valid;
  sample_block_t cdc_tr_block;
  block_tag_t cdc_tr_tag;
  tone_fb_t cdc_tr_tone;

  assign cdc_tr_valid = u_netlist.cdc_tr_valid;
  assign cdc_tr_block = u_netlist.cdc_tr_block;
  assign cdc_tr_tag   = u_netlist.cdc_tr_tag;
  assign cdc_tr_tone  = u_netlist.cdc_tr_tone;

  // Timing
  logic tr_eq_valid;
  sample_block_t tr_eq_block;
  block_tag_t tr_eq_tag;
  centre_shift_t tr_eq_centre;

  assign tr_eq_valid = u_netlist.tr_eq_valid;
  assign tr_eq_block = u_netlist.tr_eq_block;
  assign tr_eq_tag = u_netlist.tr_eq_tag;
  assign tr_eq_centre = u_netlist.tr_eq_centre;

  // Equalizer
  logic eq_foe_valid;
  symbol_block_t eq_foe_block;
  block_tag_t eq_foe_tag;
  centroid_fb_t eq_tr_centroid;

  assign eq_foe_valid = u_netlist.eq_foe_valid;
  assign eq_foe_block = u_netlist.eq_foe_block;
  assign eq_foe_tag = u_netlist.eq_foe_tag;
  assign eq_tr_centroid = u_netlist.eq_tr_centroid;

  // Estimator
  logic foe_fs_valid;
  symbol_block_t foe_fs_block;
  block_tag_t foe_fs_tag;
  nco_tag_t foe_fs_nco;

  assign foe_fs_valid = u_netlist.foe_fs_valid;
  assign foe_fs_block = u_netlist.foe_fs_block;
  assign foe_fs_tag   = u_netlist.foe_fs_tag;
  assign foe_fs_nco   = u_netlist.foe_fs_nco;

  // Frame synchronizer
  logic fs_cpr_valid;
  symbol_block_t fs_cpr_block;
  block_tag_t fs_cpr_tag;
  nco_tag_t fs_cpr_nco;
  frame_tag_t fs_cpr_frame;

  assign fs_cpr_valid = u_netlist.fs_cpr_valid;
  assign fs_cpr_block = u_netlist.fs_cpr_block;
  assign fs_cpr_tag   = u_netlist.fs_cpr_tag;
  assign fs_cpr_nco   = u_netlist.fs_cpr_nco;
  assign fs_cpr_frame = u_netlist.fs_cpr_frame;

  // Carrier
  logic cpr_dm_valid;
  symbol_block_t cpr_dm_block;
  block_tag_t cpr_dm_tag;
  frame_tag_t cpr_dm_frame;
  error_fb_t cpr_eq_error;
  freq_fb_t cpr_foe_freq;

  assign cpr_dm_valid = u_netlist.cpr_dm_valid;
  assign cpr_dm_block = u_netlist.cpr_dm_block;
  assign cpr_dm_tag   = u_netlist.cpr_dm_tag;
  assign cpr_dm_frame = u_netlist.cpr_dm_frame;
  assign cpr_eq_error = u_netlist.cpr_eq_error;
  assign cpr_foe_freq = u_netlist.cpr_foe_freq;

endmodule
