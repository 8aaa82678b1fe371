// Demapper output. Blind symbols get their magnitude levels turned back and
// their quadrant and magnitude for differential decoding, and the payload
// lanes of each block then go to the compaction and packing.
module fd_demapper_output
  import fd_pkg::*;
  import fd_demapper_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      llr_valid,
    input  llr_vec_t                  llr_x,
    input  llr_vec_t                  llr_y,
    input  side_lane_t   [ LANES-1:0] llr_lane,
    /* verilator lint_off UNUSEDSIGNAL */
    // Commit done is taken in the scaling path
    input  side_shared_t              llr_shared,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      dm_fec_valid,
    output llr_block_t                dm_fec_llr,
    output logic         [ LANES-1:0] dm_fec_lane_mask,
    output logic                      dm_fec_frame_start,
    output logic         [LANE_W-1:0] dm_fec_start_lane,
    output logic                      dm_fec_damaged,
    output logic                      frame_out
);

  // Compaction and packing
  payload_t [LANES-1:0] packed_in;
  logic [LANES-1:0] llr_keep;
  logic [LANES-1:0][RANK_W-1:0] llr_skip;

  // Blind symbols in quadrants 1 and 3 carry the magnitude levels of re on im
  // and the other way round.
  function automatic llr_symbol_t turn_back(llr_symbol_t fields, logic [1:0] format,
                                            logic odd);
    turn_back = fields;
    if (odd && (format == FMT_16QAM)) begin
      turn_back[1] = fields[3];
      turn_back[3] = fields[1];
    end else if (odd && (format == FMT_64QAM)) begin
      turn_back[1] = fields[4];
      turn_back[2] = fields[5];
      turn_back[4] = fields[1];
      turn_back[5] = fields[2];
    end
  endfunction

  // Differential decoding helpers
  function automatic logic [MAGNITUDE_W-1:0] field_magnitude(llr_t field);
    logic [LLR_W-1:0] magnitude;
    magnitude = (field < 0) ? LLR_W'(-field) : LLR_W'(field);
    return (magnitude > LLR_W'(MAGNITUDE_MAX)) ? MAGNITUDE_W'(MAGNITUDE_MAX)
                                               : magnitude[MAGNITUDE_W-1:0];
  endfunction

  function automatic differential_t differential(llr_symbol_t fields, logic [1:0] format,
                                                 logic [1:0] quadrant);
    logic [MAGNITUDE_W-1:0] re;
    logic [MAGNITUDE_W-1:0] im;
    re = field_magnitude(fields[0]);
    im = field_magnitude(fields[sign_im_field(format)]);
    differential.quadrant = quadrant;
    differential.magnitude = (re < im) ? re : im;
  endfunction

  // Packer inputs per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_payload
    logic blind;

    assign blind = llr_lane[lane].blind;
    assign packed_in[lane] = '{
            x: turn_back(llr_x[lane], llr_lane[lane].format,
                         blind && llr_lane[lane].quadrant_x[0]),
            y: turn_back(llr_y[lane], llr_lane[lane].format,
                         blind && llr_lane[lane].quadrant_y[0]),
            damaged: llr_lane[lane].damaged,
            start: llr_lane[lane].start,
            blind: blind,
            format: llr_lane[lane].format,
            differential_x: differential(llr_x[lane], llr_lane[lane].format,
                                         llr_lane[lane].quadrant_x),
            differential_y: differential(llr_y[lane], llr_lane[lane].format,
                                         llr_lane[lane].quadrant_y)
        };
    assign llr_keep[lane] = llr_lane[lane].payload;
    assign llr_skip[lane] = llr_lane[lane].skip;
  end

  // Compaction and packing
  fd_demapper_pack u_pack (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (llr_valid),
      .in_keep        (llr_keep),
      .in_skip        (llr_skip),
      .in_count       (llr_shared.count),
      .in_payload     (packed_in),
      .in_flush       (llr_shared.flush),
      .in_unlocked    (llr_shared.unlocked),
      .in_drop        (llr_shared.drop),
      .out_valid      (dm_fec_valid),
      .out_llr        (dm_fec_llr),
      .out_lane_mask  (dm_fec_lane_mask),
      .out_frame_start(dm_fec_frame_start),
      .out_start_lane (dm_fec_start_lane),
      .out_damaged    (dm_fec_damaged),
      .out_frame_pulse(frame_out)
  );

  /* verilator lint_off UNUSEDSIGNAL */

endmodule
