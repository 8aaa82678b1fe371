/* Fulton-DSP transaction-level reference model */
#ifndef FD_MODEL_H
#define FD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Build size, set once at run time */
#define FD_LANES_MAX 128
#define FD_SPB_MAX (2 * FD_LANES_MAX)
#define FD_FFT_N_MAX (4 * FD_LANES_MAX)

extern int fd_lanes;
extern int fd_spb;
extern int fd_fft_n;
extern int fd_lane_w;

/* Returns 0 on success, -1 for a size the RTL is not built at */
int fd_set_lanes(int lanes);

/* Numeric formats */
#define FD_ADC_W 8
#define FD_DATA_W 12
#define FD_PHASE_W 16
#define FD_NCO_W 32
#define FD_TRIG_W 13
#define FD_TRIG_FRAC 12
#define FD_LLR_W 6
#define FD_LLR_FIELDS 6
#define FD_CORDIC_ITER 14
#define FD_CORDIC_LAT (1 + FD_CORDIC_ITER / 2)
#define FD_POWER_W 32

#define FD_UNIT_QPSK 512
#define FD_UNIT_16QAM 229
#define FD_UNIT_64QAM 112

/* Frame format */
#define FD_FRAME_LEN 16384
#define FD_INDEX_W 14
#define FD_HEADER_LEN 64
#define FD_SPACING_MIN 16
#define FD_SPACING_MAX 128
#define FD_SPACING_W 8
#define FD_PRBS_W 15
#define FD_SEED_X_DEFAULT 0x6EDD
#define FD_SEED_Y_DEFAULT 0x521D

/* Carrier recovery limits */
#define FD_AVG_M_MAX 2
#define FD_WINDOW_N_MAX 15
#define FD_ML_STAGES_MAX 2
#define FD_HALO_MAX ((1 + FD_ML_STAGES_MAX) * FD_WINDOW_N_MAX)
/* The longest reference interval, at the end of a frame, is S + 15 */
#define FD_CPR_INTERVAL_MAX (FD_SPACING_MAX + 15)
#define FD_CPR_FRONT_SYMBOLS ((FD_AVG_M_MAX + 1) * FD_SPACING_MAX + 15)

/* Latency budgets in cycles */
#define FD_LAT_FE 12
#define FD_LAT_CDC 96
#define FD_LAT_TR 24
#define FD_LAT_EQ 24
#define FD_LAT_FOE 12
#define FD_LAT_FS 16
#define FD_LAT_CPR 128
#define FD_LAT_DM 28

/* Feedback delays in valid blocks */
#define FD_SEQ_W 10
#define FD_SEQ_MOD (1 << FD_SEQ_W)
#define FD_DELAY_TONE 8
#define FD_DELAY_CENTROID (FD_LAT_TR + FD_LAT_EQ + 16)
#define FD_DELAY_EQ_SHORT 32

/* Constants that follow LANES */
int fd_cpr_lookahead_blocks(void);
int fd_cpr_front_blocks(void);
int fd_cpr_refs_max(void);
int fd_fs_window_blocks(void);
int fd_delay_cpr_path(void);
int fd_delay_eq_long(void);
int fd_delay_freq(void);

/* Complex value, each component holds a DATA_W-bit integer between units */
typedef struct {
  int32_t re;
  int32_t im;
} fd_cplx_t;

/* Exact complex intermediate */
typedef struct {
  int64_t re;
  int64_t im;
} fd_cplx64_t;

/* Index 0 is the earliest sample or symbol */
typedef struct {
  int8_t xi[FD_SPB_MAX];
  int8_t xq[FD_SPB_MAX];
  int8_t yi[FD_SPB_MAX];
  int8_t yq[FD_SPB_MAX];
} fd_adc_block_t;

typedef struct {
  fd_cplx_t x[FD_SPB_MAX];
  fd_cplx_t y[FD_SPB_MAX];
} fd_sample_block_t;

typedef struct {
  fd_cplx_t x[FD_LANES_MAX];
  fd_cplx_t y[FD_LANES_MAX];
} fd_symbol_block_t;

/* Block sideband */
typedef struct {
  uint32_t seq;
  int commit;
  int drop;
} fd_tag_t;

typedef struct {
  uint32_t phase;
  uint32_t freq;
} fd_nco_tag_t;

typedef struct {
  int lock;
  uint32_t index;
  uint8_t epoch[FD_LANES_MAX];
  int cfg_epoch;
} fd_frame_tag_t;

/* Pilot flags and known bits (bit_re << 1 | bit_im) that carrier recovery hands to the monitor
 * with each output block, pilots of locked blocks only */
typedef struct {
  uint8_t pilot[FD_LANES_MAX];
  uint8_t bits[2][FD_LANES_MAX];
} fd_pilot_refs_t;

typedef enum { FD_FMT_QPSK = 0, FD_FMT_16QAM = 1, FD_FMT_64QAM = 2 } fd_format_e;

typedef enum { FD_EQ_CMA = 0, FD_EQ_RDE = 1, FD_EQ_DD = 2 } fd_eq_mode_e;

/* Unit configuration, field for field as in fd_pkg */
typedef struct {
  uint32_t skew_int[4];  /* 3 bits, tributaries XI, XQ, YI, YQ */
  uint32_t skew_frac[4]; /* 6 bits */
  int dc_enable;
  int gain_enable;
  int orth_enable;
  uint32_t dc_shift;   /* 4 bits */
  uint32_t gain_shift; /* 4 bits */
  uint32_t orth_shift; /* 4 bits */
  uint32_t power_target; /* 24 bits */
} fd_fe_cfg_t;

typedef struct {
  int32_t beta;
  uint32_t scan_blocks; /* 16 bits */
  int scan_start;
  int32_t scan_min;
  int32_t scan_max;
  uint32_t scan_coarse; /* 24 bits */
  uint32_t scan_fine;   /* 24 bits */
} fd_cdc_cfg_t;

typedef struct {
  int loop_enable;
  int track;
  int centroid_enable;
  uint32_t kp_shift_acq; /* 5 bits each */
  uint32_t ki_shift_acq;
  uint32_t kp_shift_trk;
  uint32_t ki_shift_trk;
} fd_tr_cfg_t;

typedef struct {
  uint32_t mode;   /* fd_eq_mode_e */
  uint32_t format; /* fd_format_e */
  int freeze;
  int tap_init;
  int row_exchange;
  int32_t y_shift; /* 4 bits signed */
  int y_reload;
  uint32_t mu_shift_cma; /* 5 bits each */
  uint32_t mu_shift_rde;
  uint32_t mu_shift_dd;
  int guard_enable;
  uint32_t guard_threshold; /* 16 bits */
  uint32_t guard_blocks;    /* 8 bits */
  int center_enable;
} fd_eq_cfg_t;

typedef struct {
  int32_t freq_base;
  int track_enable;
  uint32_t ki_shift; /* 5 bits */
  int search_start;
  uint32_t search_coarse; /* 24 bits */
  uint32_t search_fine;   /* 24 bits */
  uint32_t format;        /* FRAME_FORMAT.FORMAT on its own port, for the search grid */
} fd_foe_cfg_t;

typedef struct {
  uint32_t lock_hits;     /* 4 bits */
  uint32_t unlock_misses; /* 4 bits */
  uint32_t threshold;     /* 8 bits */
} fd_fs_cfg_t;

typedef struct {
  uint32_t format; /* fd_format_e */
  uint32_t spacing;
  uint32_t seed_x;
  uint32_t seed_y;
  int blind;
  uint32_t avg_m;
  uint32_t window_n;
  uint32_t ml_stages;
  int bps_16;
  int triangular;
  uint32_t noise_shift;
  uint32_t llr_shift;
} fd_frame_cfg_t;

/* Unit status toward control */
typedef struct {
  int valid;
  uint32_t power;
} fd_fe_status_t;

typedef struct {
  int bank_ready;
  int scan_started;
  int scan_done;
  int32_t scan_beta;
} fd_cdc_status_t;

typedef struct {
  int overflow;
  int32_t clock_offset;
} fd_tr_status_t;

typedef struct {
  int singularity;
  int32_t centroid; /* 8 bits signed */
} fd_eq_status_t;

/* Feedback between units, tagged with the block it was measured on */
typedef struct {
  int64_t re; /* 32-bit signed */
  int64_t im;
} fd_tone_t;

typedef struct {
  int valid;
  uint32_t seq;
  fd_tone_t xx;
  fd_tone_t xy;
  fd_tone_t yx;
  fd_tone_t yy;
} fd_tone_fb_t;

typedef struct {
  int valid;
  uint32_t seq;
  int32_t offset; /* 8 bits signed */
} fd_centroid_fb_t;

typedef struct {
  int valid;
  uint32_t seq;
  fd_symbol_block_t error;
} fd_error_fb_t;

/* Centering step between timing recovery and the equalizer, the pair only with a step of -1 */
typedef struct {
  int32_t step; /* 2 bits signed */
  fd_cplx_t x[2];
  fd_cplx_t y[2];
} fd_centre_shift_t;

typedef struct {
  int valid;
  uint32_t seq;
  int32_t error; /* 24 bits signed */
} fd_freq_fb_t;

/* Rounding and saturation */
int64_t fd_rshift(int64_t x, int k);
int64_t fd_round(int64_t x, int k);
int64_t fd_sat(int64_t x, int w);
int64_t fd_wrap(int64_t x, int w);
int fd_sat_hit(int64_t x, int w);
int64_t fd_round_half_away(double v);

/* Sine and cosine table */
int32_t fd_trig_table(int a);
void fd_trig(uint32_t phase, int32_t *cos_value, int32_t *sin_value);

/* Rotation of z by a 16-bit phase, saturated to width bits */
fd_cplx_t fd_rotate(fd_cplx_t z, uint32_t phase, int width);

/* Vectoring CORDIC, in_w-bit signed inputs */
extern const int32_t fd_cordic_atan[FD_CORDIC_ITER];
void fd_cordic(int64_t x, int64_t y, int in_w, uint32_t *phase, int64_t *magnitude);

/* Frame PRBS, x^15 + x^14 + 1 */
typedef struct {
  uint32_t state;
} fd_prbs_t;

void fd_prbs_init(fd_prbs_t *prbs, uint32_t seed);
int fd_prbs_step(fd_prbs_t *prbs);
/* Bits of symbol i after a restart with seed, bit 1 in-phase and bit 0 quadrature */
uint32_t fd_prbs_symbol_bits(uint32_t seed, uint32_t index);
fd_cplx_t fd_prbs_symbol(uint32_t seed, uint32_t index);
/* Frame role of index i for a pilot spacing, 0 payload, 1 header, 2 pilot */
int fd_frame_role(uint32_t index, uint32_t spacing);

/* Sequence arithmetic modulo 2^SEQ_W */
static inline uint32_t fd_seq_add(uint32_t seq, int delta) {
  return (uint32_t)((int64_t)seq + delta) & (FD_SEQ_MOD - 1);
}

/* Packed vector layout of fd_pkg types over 32-bit words (svBitVecVal) */
uint64_t fd_bits_get(const uint32_t *words, int lsb, int width);
void fd_bits_put(uint32_t *words, int lsb, int width, uint64_t value);
int64_t fd_bits_get_signed(const uint32_t *words, int lsb, int width);

int fd_sample_block_bits(void);
int fd_symbol_block_bits(void);
void fd_sample_block_unpack(const uint32_t *words, fd_sample_block_t *block);
void fd_sample_block_pack(const fd_sample_block_t *block, uint32_t *words);
void fd_symbol_block_unpack(const uint32_t *words, fd_symbol_block_t *block);
void fd_symbol_block_pack(const fd_symbol_block_t *block, uint32_t *words);
void fd_adc_vec_unpack(const uint32_t *words, int8_t *samples);

/* block_tag_t is {seq, commit, drop} in 12 bits */
uint32_t fd_tag_pack(const fd_tag_t *tag);
void fd_tag_unpack(uint32_t bits, fd_tag_t *tag);

/* Configuration structs from their packed fd_pkg form */
int fd_fe_cfg_bits(void);
void fd_fe_cfg_unpack(const uint32_t *words, fd_fe_cfg_t *cfg);
int fd_cdc_cfg_bits(void);
void fd_cdc_cfg_unpack(const uint32_t *words, fd_cdc_cfg_t *cfg);
int fd_tr_cfg_bits(void);
void fd_tr_cfg_unpack(const uint32_t *words, fd_tr_cfg_t *cfg);
int fd_eq_cfg_bits(void);
void fd_eq_cfg_unpack(const uint32_t *words, fd_eq_cfg_t *cfg);

int fd_foe_cfg_bits(void);
void fd_foe_cfg_unpack(const uint32_t *words, fd_foe_cfg_t *cfg);
int fd_fs_cfg_bits(void);
void fd_fs_cfg_unpack(const uint32_t *words, fd_fs_cfg_t *cfg);
int fd_frame_cfg_bits(void);
void fd_frame_cfg_unpack(const uint32_t *words, fd_frame_cfg_t *cfg);

/* nco_tag_t {phase, freq} and frame_tag_t {lock, index, epoch, cfg_epoch} */
int fd_nco_tag_bits(void);
void fd_nco_tag_pack(const fd_nco_tag_t *tag, uint32_t *words);
void fd_nco_tag_unpack(const uint32_t *words, fd_nco_tag_t *tag);
int fd_frame_tag_bits(void);
void fd_frame_tag_pack(const fd_frame_tag_t *tag, uint32_t *words);
void fd_frame_tag_unpack(const uint32_t *words, fd_frame_tag_t *tag);

/* Tone feedback, {valid, seq, xx, xy, yx, yy} */
int fd_tone_fb_bits(void);
void fd_tone_fb_pack(const fd_tone_fb_t *tone, uint32_t *words);
void fd_tone_fb_unpack(const uint32_t *words, fd_tone_fb_t *tone);

/* Other feedback, each {valid, seq, content} */
int fd_centroid_fb_bits(void);
void fd_centroid_fb_pack(const fd_centroid_fb_t *feedback, uint32_t *words);
void fd_centroid_fb_unpack(const uint32_t *words, fd_centroid_fb_t *feedback);
int fd_error_fb_bits(void);
void fd_error_fb_pack(const fd_error_fb_t *feedback, uint32_t *words);
void fd_error_fb_unpack(const uint32_t *words, fd_error_fb_t *feedback);
int fd_freq_fb_bits(void);
void fd_freq_fb_pack(const fd_freq_fb_t *feedback, uint32_t *words);
void fd_freq_fb_unpack(const uint32_t *words, fd_freq_fb_t *feedback);

/* centre_shift_t is {step, x[1:0], y[1:0]} */
int fd_centre_shift_bits(void);
void fd_centre_shift_pack(const fd_centre_shift_t *centre, uint32_t *words);
void fd_centre_shift_unpack(const uint32_t *words, fd_centre_shift_t *centre);

/* Model error reporting, the testbench fails on a non-zero count */
extern int fd_model_errors;
void fd_model_error(const char *format, ...);

#ifdef __cplusplus
}
#endif

#endif
