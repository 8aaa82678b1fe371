/* Reference model of the symbol-domain units: frequency offset estimator,
 * frame synchronizer, carrier recovery and demapper */
#ifndef FD_MODEL_UNITS_B_H
#define FD_MODEL_UNITS_B_H

#include <stdint.h>

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Status toward control, field for field as in fd_pkg */
typedef struct {
  int search_started;
  int search_done;
  uint32_t freq;
} fd_foe_status_t;

typedef struct {
  int same_header;
  int lock;
  int locked_event;
  int unlocked_event;
  int header_found;
  int swap;
  int32_t lane_distance; /* LANE_W + 1 bits signed */
  uint32_t quadrant_x;
  uint32_t quadrant_y;
} fd_fs_status_t;

typedef struct {
  int slip_x;
  int slip_y;
} fd_cpr_status_t;

typedef struct {
  int commit_done;
  int frame_out;
} fd_dm_status_t;

/* Packed forms of the statuses */
uint32_t fd_fs_status_pack(const fd_fs_status_t *status);
uint64_t fd_foe_status_pack(const fd_foe_status_t *status);

/* Frequency offset estimator ---------------------------------------------- */

#define FD_FREQ_FB_DEPTH_MAX 256
#define FD_SEARCH_SYMBOLS 128
#define FD_SEARCH_COARSE_TRIALS 179
#define FD_SEARCH_FINE_TRIALS 11

typedef struct {
  fd_foe_cfg_t cfg;
  uint32_t integrator;
  uint32_t accumulator;
  int fb_depth;
  int fb_pending[FD_FREQ_FB_DEPTH_MAX];
  uint32_t fb_seq[FD_FREQ_FB_DEPTH_MAX];
  int32_t fb_error[FD_FREQ_FB_DEPTH_MAX];
  fd_foe_status_t status;
  /* frequency search */
  int search_running;
  int search_block;
  uint32_t search_coarse;
  uint32_t search_fine;
  uint32_t search_format;
  fd_cplx_t search_capture[FD_SEARCH_SYMBOLS];
  int32_t search_coarse_word;
  int32_t search_result;
  int search_starts;
  int search_landings;
  /* landed result kept for marked blocks until control's copy is visible */
  int result_pending;
  int32_t landed_result;
  int pending_loads;
} fd_freq_state_t;

/* Blocks from a search start to the block that takes the result */
int fd_freq_search_blocks(void);
/* Control's copy of a landed result into FOE_FREQ_BASE, which clears the pending result */
void fd_freq_copy_seen(fd_freq_state_t *state);
/* Metric M of one trial word on a capture */
uint32_t fd_freq_search_metric(const fd_cplx_t *capture, int32_t word, uint32_t format);
/* Winning coarse word and search result of a capture */
int32_t fd_freq_search(const fd_cplx_t *capture, uint32_t coarse, uint32_t fine, uint32_t format,
                       int32_t *coarse_word);

void fd_freq_reset(fd_freq_state_t *state, const fd_foe_cfg_t *active);
/* A feedback result, to be given before a block that arrives in the same cycle */
void fd_freq_feedback(fd_freq_state_t *state, const fd_freq_fb_t *feedback);
void fd_freq_block(fd_freq_state_t *state, const fd_symbol_block_t *in, const fd_tag_t *tag,
                   const fd_foe_cfg_t *active, fd_symbol_block_t *out, fd_nco_tag_t *nco);

/* Frame synchronizer ------------------------------------------------------ */

#define FD_FS_WINDOW_MAX 9

typedef struct {
  int hit;
  int lane;
  uint32_t quadrant;
} fd_fs_pair_result_t;

typedef struct {
  int valid;
  int lane;
  uint32_t quadrant;
} fd_fs_memory_t;

typedef struct {
  /* settings and references */
  fd_fs_cfg_t cfg;
  int hx[FD_HEADER_LEN][2];
  int hy[FD_HEADER_LEN][2];
  /* window, oldest first */
  int count;
  int8_t rho[FD_FS_WINDOW_MAX][2][FD_LANES_MAX][2];
  fd_symbol_block_t block[FD_FS_WINDOW_MAX];
  fd_tag_t tag[FD_FS_WINDOW_MAX];
  fd_nco_tag_t nco[FD_FS_WINDOW_MAX];
  /* flywheel */
  int lock;
  uint32_t hits;
  uint32_t misses;
  uint32_t next;
  /* sideband */
  int epoch;
  int newest;
  /* header report: [orientation][side], orientation 0 straight, side 0 A */
  fd_fs_memory_t memory[2][2];
  /* same-header report: [orientation][side], orientation 0 same-X, side 0 A */
  fd_fs_memory_t same_memory[2][2];
  int last_lock;
  fd_fs_status_t status;
} fd_framesync_state_t;

void fd_framesync_reset(fd_framesync_state_t *state, const fd_fs_cfg_t *fs_cfg,
                        const fd_frame_cfg_t *frame_cfg);
/* Returns 1 when a block leaves, with its outputs and the status that goes with it */
int fd_framesync_block(fd_framesync_state_t *state, const fd_symbol_block_t *in,
                       const fd_tag_t *tag, const fd_nco_tag_t *nco, const fd_fs_cfg_t *fs_cfg,
                       const fd_frame_cfg_t *frame_cfg, fd_symbol_block_t *out,
                       fd_tag_t *out_tag, fd_nco_tag_t *out_nco, fd_frame_tag_t *out_frame);

/* Known symbols shared by carrier recovery and the demapper */
typedef struct {
  uint32_t format;
  uint32_t spacing;
  uint32_t avg_m;
  uint32_t seed[2];
  uint32_t noise_shift;
  uint32_t llr_shift;
} fd_lane_cfg_t;

void fd_lane_cfg_from(const fd_frame_cfg_t *cfg, fd_lane_cfg_t *lane);
/* 0 payload, 1 header, 2 pilot */
int fd_lane_role(uint32_t index, const fd_lane_cfg_t *lane);
/* Known sign pair of polarization pol at a frame index */
void fd_known_signs(uint32_t seed, uint32_t index, int *a, int *b);

/* Carrier recovery ------------------------------------------------------- */

#define FD_CPR_BLOCKS_MAX 80
#define FD_CPR_REF_RING 4096
#define FD_CPR_STREAM 4096
#define FD_CPR_ANGLES 16

typedef struct {
  int interval;
  int rinterval;    /* reference interval */
  uint32_t pos;
  int m;
  int64_t r[2][2];  /* [pol][re, im] */
  int phase_ready;
  uint32_t phase[2];
  int64_t lane;     /* lane stream position */
} fd_cpr_ref_t;

/* One lane of the lane stream, both polarizations, with what the search finds for it */
typedef struct {
  fd_cplx_t z[2];
  uint32_t index;     /* frame index */
  int interval;       /* -1 for an unlocked block */
  int first;          /* first lane of its lock interval */
  int rinterval;      /* reference interval, -1 for a blind or unlocked lane */
  int ranchor;        /* first lane of a reference interval after a blind lane */
  int unchecked;      /* reference whose slip check is suspended */
  int format;
  int known;
  int known_value[2][2];
  int reference;      /* closes a header group or is a pilot */
  int64_t ref_last;   /* last reference at or before the lane */
  int window_n;
  int angles;
  int stages;
  int triangular;
  /* derived on demand, flags cover both polarizations */
  int have_phase;
  uint32_t phase[2];
  int half;           /* h, in the half of its pilot interval nearer to F */
  int quarters[2];    /* n(Q) of a reference lane */
  fd_cplx_t derotated[2];
  int have_metric;
  uint32_t metric[2][FD_CPR_ANGLES];
  int8_t level[2][FD_CPR_ANGLES][2];
  int have_search;
  uint32_t offset0[2];
  int level0[2][2];
  int have_c0;
  int c0[2];          /* quarter count of the search offsets */
  int have_ml1;
  uint32_t offset1[2];
  int have_ml2;
  uint32_t offset2[2];
  int have_count;
  int count[2];       /* before correction */
  int carry[2];       /* count handed to the next lane, 0 after an anchor */
  int slip[2];        /* a correction at this reference, reported as a slip */
  int turn[2];        /* quarter turns applied at the output */
  int blind;          /* no reference, pilot phase 0, count set at the header */
} fd_cpr_lane_t;

typedef struct {
  fd_symbol_block_t block;
  fd_tag_t tag;
  fd_nco_tag_t nco;
  fd_frame_tag_t frame;
  int interval;
  int64_t lane_first; /* lane stream position of lane 0 */
  /* references whose lane lies in this block, ids into the ring */
  int64_t ref_first;
  int ref_count;
  fd_pilot_refs_t pilots;
} fd_cpr_block_t;

typedef struct {
  fd_frame_cfg_t copy[2];
  uint64_t blocks;
  int interval;          /* id of the current lock interval */
  int interval_open;     /* last valid block was locked */
  int64_t q_history[2][15][2];
  fd_cpr_ref_t ref[FD_CPR_REF_RING];
  int64_t ref_total;     /* references made since reset */
  int closed_interval;   /* highest interval id known to have ended */
  int rinterval;         /* id of the current reference interval */
  int rinterval_open;    /* last lane was a locked lane that is not blind */
  int closed_rinterval;  /* highest reference interval id known to have ended */
  int suspend;           /* header references of a frame after blind lanes go unchecked */
  fd_cpr_lane_t lane[FD_CPR_STREAM];
  int64_t lane_total;    /* lanes of valid blocks since reset */
  int64_t lane_released; /* lanes that have left */
  fd_cpr_block_t queue[FD_CPR_BLOCKS_MAX];
  int queue_head;
  int queue_count;
  fd_cpr_status_t status; /* of the last block that left */
  fd_pilot_refs_t pilots; /* of the last block that left */
  /* corrections since reset, for the slip target: slips, and fold crossings of the symbol path */
  int64_t corrections_slip;
  int64_t corrections_fold;
} fd_carrier_state_t;

void fd_carrier_reset(fd_carrier_state_t *state, const fd_frame_cfg_t *active);
/* Returns 1 when block m − K leaves, with its decision and frequency errors, each valid when
 * that block is locked; its slip status is in state->status. */
int fd_carrier_block(fd_carrier_state_t *state, const fd_symbol_block_t *in, const fd_tag_t *tag,
                     const fd_nco_tag_t *nco, const fd_frame_tag_t *frame,
                     const fd_frame_cfg_t *active, fd_symbol_block_t *out, fd_tag_t *out_tag,
                     fd_frame_tag_t *out_frame, fd_error_fb_t *error, fd_freq_fb_t *freq);
uint32_t fd_cpr_rs(int g);

/* Demapper --------------------------------------------------------------- */

typedef struct {
  int8_t llr[2][FD_LLR_FIELDS]; /* [pol][field] */
  int damaged;
  int frame_start;
} fd_dm_symbol_t;

typedef struct {
  int valid;
  int8_t llr[2][FD_LANES_MAX][FD_LLR_FIELDS];
  uint8_t lane_mask[FD_LANES_MAX];
  int frame_start;
  uint32_t start_lane;
  int damaged;
} fd_dm_word_t;

typedef struct {
  fd_frame_cfg_t copy[2];
  uint32_t noise[2];
  fd_dm_symbol_t buffer[2 * FD_LANES_MAX];
  int buffered;
  int damaged_state;
  int last_lock;
  int armed;
  int armed_copy;
  /* differential reference of blind mode per polarization: quadrant and sign field magnitudes */
  int reference_valid[2];
  int reference_quadrant[2];
  int reference_magnitude[2][2];
  /* per block results for the testbench */
  uint32_t gain[2][2]; /* [copy][pol] of the last block */
} fd_demapper_state_t;

void fd_demapper_reset(fd_demapper_state_t *state, const fd_frame_cfg_t *active);
/* Returns 1 when the block gives a word; commit_done tells the status pulse */
int fd_demapper_block(fd_demapper_state_t *state, const fd_symbol_block_t *in,
                      const fd_tag_t *tag, const fd_frame_tag_t *frame,
                      const fd_frame_cfg_t *active, fd_dm_word_t *word, int *commit_done,
                      int *payload_count, int *pilot_count, int *header_count);
uint32_t fd_dm_gain(uint32_t noise, uint32_t format, uint32_t llr_shift);
void fd_dm_llr(const fd_cplx_t *z, uint32_t format, uint32_t gain, int8_t *fields);

int fd_llr_block_bits(void);
void fd_dm_word_pack_llr(const fd_dm_word_t *word, uint32_t *words);

#ifdef __cplusplus
}
#endif

#endif
