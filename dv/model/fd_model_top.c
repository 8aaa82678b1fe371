/* Chained slice model and its DPI-C entry points */
#include "fd_model_top.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "fd_model_cdc.h"
#include "fd_model_equalizer.h"
#include "fd_model_frontend.h"
#include "fd_model_perfmon.h"
#include "fd_model_timing.h"
#include "fd_model_units_b.h"
#include "fd_channel.h"

const char *const fd_top_boundary_name[FD_TOP_BOUNDARIES] = {
    "fe_cdc", "cdc_tr", "cdc_tr_tone", "tr_eq", "eq_foe", "eq_tr_centroid",
    "foe_fs", "fs_cpr", "cpr_dm", "cpr_eq_error", "cpr_foe_freq", "fec"};

fd_ctrl_state_t fd_top_ctrl;

/* Unit states */
static fd_fe_state_t fe_state;
static fd_cdc_state_t cdc_state;
static fd_tr_state_t tr_state;
static fd_eq_state_t eq_state;
static fd_freq_state_t foe_state;
static int freq_feedback_held;

/* Control's copy of a search result. Under a simulator it waits for the slice to present the
 * landing block at the estimator's output, and the testbench makes it in control's copy cycle. */
static int search_copy_by_slice;
static int search_copy_owed;
static int search_copy_presented;
static uint64_t search_copy_entry;
static uint32_t search_copy_value;
static fd_framesync_state_t fs_state;
static fd_carrier_state_t cpr_state;
static fd_demapper_state_t dm_state;

/* Compensator output waiting for its cycle at the timing recovery input */
#define CDC_FIFO 512
static fd_sample_block_t cdc_block[CDC_FIFO];
static fd_tag_t cdc_tag[CDC_FIFO];
static int cdc_head;
static int cdc_count;

/* Expectations per boundary */
#define EXPECT_DEPTH 2048
typedef struct {
  uint32_t *words;
  uint32_t *seq;
  int head;
  int count;
  int word_count;
  uint64_t compared;
} expect_queue_t;

static expect_queue_t expect[FD_TOP_BOUNDARIES];

static int tag_bits(void) { return FD_SEQ_W + 2; }

int fd_top_width(int boundary) {
  switch (boundary) {
    case FD_TOP_FE:
    case FD_TOP_CDC: return tag_bits() + fd_sample_block_bits();
    case FD_TOP_TR: return tag_bits() + fd_sample_block_bits() + fd_centre_shift_bits();
    case FD_TOP_TONE: return fd_tone_fb_bits();
    case FD_TOP_EQ: return tag_bits() + fd_symbol_block_bits();
    case FD_TOP_CENTROID: return fd_centroid_fb_bits();
    case FD_TOP_FOE: return tag_bits() + fd_nco_tag_bits() + fd_symbol_block_bits();
    case FD_TOP_FS:
      return tag_bits() + fd_nco_tag_bits() + fd_frame_tag_bits() + fd_symbol_block_bits();
    case FD_TOP_CPR: return tag_bits() + fd_frame_tag_bits() + fd_symbol_block_bits();
    case FD_TOP_ERROR: return fd_error_fb_bits();
    case FD_TOP_FREQ: return fd_freq_fb_bits();
    case FD_TOP_FEC: return 1 + fd_lane_w + 1 + fd_lanes + fd_llr_block_bits();
    default: return 0;
  }
}

static void queues_clear(void) {
  int b;
  for (b = 0; b < FD_TOP_BOUNDARIES; b++) {
    int words = (fd_top_width(b) + 31) / 32;
    if (expect[b].words == NULL || expect[b].word_count != words) {
      free(expect[b].words);
      free(expect[b].seq);
      expect[b].words = (uint32_t *)calloc((size_t)EXPECT_DEPTH * (size_t)words, sizeof(uint32_t));
      expect[b].seq = (uint32_t *)calloc(EXPECT_DEPTH, sizeof(uint32_t));
      expect[b].word_count = words;
    }
    expect[b].head = 0;
    expect[b].count = 0;
  }
  cdc_head = 0;
  cdc_count = 0;
}

/* Slot for a new expectation, zeroed */
static uint32_t *expect_push(int boundary, uint32_t seq) {
  expect_queue_t *queue = &expect[boundary];
  int slot;
  uint32_t *words;
  if (queue->count == EXPECT_DEPTH) {
    fd_model_error("top: expectation queue %s overflows", fd_top_boundary_name[boundary]);
    queue->head = (queue->head + 1) % EXPECT_DEPTH;
    queue->count--;
  }
  slot = (queue->head + queue->count) % EXPECT_DEPTH;
  queue->count++;
  words = queue->words + (size_t)slot * (size_t)queue->word_count;
  memset(words, 0, sizeof(uint32_t) * (size_t)queue->word_count);
  queue->seq[slot] = seq;
  return words;
}

/* Copy a packed part into a boundary value at lsb */
static int put_part(uint32_t *words, int lsb, const uint32_t *part, int width) {
  int bit;
  for (bit = 0; bit < width; bit += 32) {
    int chunk = width - bit < 32 ? width - bit : 32;
    fd_bits_put(words, lsb + bit, chunk, fd_bits_get(part, bit, chunk));
  }
  return lsb + width;
}

static uint32_t scratch[FD_SPB_MAX * 2 * 2];

static int put_tag(uint32_t *words, int lsb, const fd_tag_t *tag) {
  fd_bits_put(words, lsb, tag_bits(), fd_tag_pack(tag));
  return lsb + tag_bits();
}

static int put_sample_block(uint32_t *words, int lsb, const fd_sample_block_t *block) {
  memset(scratch, 0, sizeof(scratch));
  fd_sample_block_pack(block, scratch);
  return put_part(words, lsb, scratch, fd_sample_block_bits());
}

static int put_symbol_block(uint32_t *words, int lsb, const fd_symbol_block_t *block) {
  memset(scratch, 0, sizeof(scratch));
  fd_symbol_block_pack(block, scratch);
  return put_part(words, lsb, scratch, fd_symbol_block_bits());
}

static int put_nco(uint32_t *words, int lsb, const fd_nco_tag_t *nco) {
  memset(scratch, 0, sizeof(scratch));
  fd_nco_tag_pack(nco, scratch);
  return put_part(words, lsb, scratch, fd_nco_tag_bits());
}

static int put_frame(uint32_t *words, int lsb, const fd_frame_tag_t *frame) {
  memset(scratch, 0, sizeof(scratch));
  fd_frame_tag_pack(frame, scratch);
  return put_part(words, lsb, scratch, fd_frame_tag_bits());
}

/* Control and resets ------------------------------------------------------ */


/* Commit copies whose marker has not reached the front end yet, and marked blocks that have
 * not left the demapper */
static int copies_owed;
static int markers_in_flight;

/* Control modelled cycle by cycle. The chain runs ahead of the slice, so each status it makes
 * waits here until the cycle in which control sees it. The delays are the units' latencies: the
 * front end's status and output come together, scan_started and scan_done follow the
 * compensator's input valid by one cycle, and the symbol units count from the cycle in which
 * timing recovery emits a block (17 to its output, 9 each for the equalizer and the estimator, 10
 * for the frame synchronizer after its window, 127 for carrier recovery after its delay and 24 to
 * the demapper's commit_done), plus the cycle in which control registers the status. */
/* The testbench names kinds by number (fd_top_dpi_event_cycle), so new kinds go last */
enum {
  EVENT_BLOCK,
  EVENT_SCAN_DONE,
  EVENT_SEARCH_BUSY,
  EVENT_SEARCH_DONE,
  EVENT_SAME_HEADER,
  EVENT_HEADER,
  EVENT_LOCK,
  EVENT_COMMIT_DONE,
  EVENT_SLIP,
  EVENT_SCAN_STARTED,
  EVENT_SEARCH_STARTED
};

#define SEEN_BLOCK 1
#define SEEN_SCAN_DONE 2
#define SEEN_SEARCH_BUSY (17 + 9 + 2)
#define SEEN_SEARCH_DONE (17 + 9 + 9 + 1)
#define SEEN_FRAMESYNC (17 + 9 + 9 + 10 + 1)
#define SEEN_SLIP (17 + 9 + 9 + 10 + 127 + 1)
#define SEEN_COMMIT_DONE (17 + 9 + 9 + 10 + 127 + 24 + 1)

typedef struct {
  int64_t due;
  int kind;
  uint32_t value;
  int32_t extra;
} ctrl_event_t;

#define EVENT_DEPTH 4096
static ctrl_event_t events[EVENT_DEPTH];
static int event_head;
static int event_count;
static int cycle_mode;
static int64_t now_cycle;
static int64_t ctrl_first_cycle;
static int64_t events_cut;
static int64_t ctrl_last_cycle;
static int frame_lock_seen;
static int frame_lock_sent;
static int swap_seen;
static int lane_distance_seen;

/* Same-header reports when the testbench starts the commits on its COMMIT.GO. Under a simulator
 * a report waits in the status queue for the cycle in which control sees it, and the request flag
 * takes it only for an access, copy or marker after that cycle. Without one it sets the flag when
 * the chain makes it. */
static int same_header_by_slice;
static int64_t access_cycle;

/* Accept cycles of the last marked blocks */
#define MARKED_DEPTH 16
static int64_t marked_cycle[MARKED_DEPTH];
static int marked_next;

static void event_push(int delay, int kind, uint32_t value, int32_t extra) {
  ctrl_event_t *event;
  int64_t due = now_cycle + delay;
  if (events_cut >= 0 && due > events_cut) return;
  if (event_count == EVENT_DEPTH) {
    fd_model_error("top: control status queue overflows");
    return;
  }
  /* Delays differ by kind, so keep the queue in order of the cycle due */
  {
    int slot = (event_head + event_count) % EVENT_DEPTH;
    int at = event_count;
    while (at > 0) {
      int previous = (event_head + at - 1) % EVENT_DEPTH;
      if (events[previous].due <= due) break;
      events[slot] = events[previous];
      slot = previous;
      at--;
    }
    event = &events[slot];
  }
  event_count++;
  event->due = due;
  event->kind = kind;
  event->value = value;
  event->extra = extra;
}

static void events_clear(void) {
  event_head = 0;
  event_count = 0;
  events_cut = -1;
  frame_lock_sent = 0;
}

/* STATUS.FRAME_LOCK and FE_POWER are the registers that take the unit status, so in cycle c they
 * hold what control sees in c, while the control model has run up to cycle c - 1 */
static uint32_t status_register(uint32_t address, uint32_t value) {
  int lock = frame_lock_seen;
  uint32_t power = fd_top_ctrl.fe_power;
  int i;
  for (i = 0; i < event_count; i++) {
    const ctrl_event_t *event = &events[(event_head + i) % EVENT_DEPTH];
    if (event->due > ctrl_last_cycle + 1) break;
    if (event->kind == EVENT_LOCK) lock = (int)event->value;
    if (event->kind == EVENT_BLOCK) power = event->value;
  }
  if (address == 0x040u) return (value & ~8u) | (lock ? 8u : 0u);
  return power;
}


/* Reports that control saw before cycle 'before' set the request flag */
static void same_header_catch_up(int64_t before) {
  if (cycle_mode) return;
  while (event_count > 0 && events[event_head].due < before) {
    if (events[event_head].kind == EVENT_SAME_HEADER) fd_ctrl_same_header(&fd_top_ctrl);
    event_head = (event_head + 1) % EVENT_DEPTH;
    event_count--;
  }
}

void fd_top_ctrl_reset(void) {
  int i;
  fd_ctrl_reset(&fd_top_ctrl);
  fd_pm_reset();
  events_clear();
  ctrl_last_cycle = -1;
  frame_lock_seen = 0;
  swap_seen = 0;
  lane_distance_seen = 0;
  for (i = 0; i < MARKED_DEPTH; i++) marked_cycle[i] = -1;
}

void fd_top_datapath_reset(void) {
  fd_fe_cfg_t fe_cfg;
  fd_tr_cfg_t tr_cfg;
  fd_eq_cfg_t eq_cfg;
  fd_foe_cfg_t foe_cfg;
  fd_fs_cfg_t fs_cfg;
  fd_frame_cfg_t frame_cfg;
  fd_ctrl_fe_cfg(&fd_top_ctrl, &fe_cfg);
  fd_ctrl_tr_cfg(&fd_top_ctrl, &tr_cfg);
  fd_ctrl_eq_cfg(&fd_top_ctrl, &eq_cfg);
  fd_ctrl_foe_cfg(&fd_top_ctrl, &foe_cfg);
  fd_ctrl_fs_cfg(&fd_top_ctrl, &fs_cfg);
  fd_ctrl_frame_cfg(&fd_top_ctrl, &frame_cfg);
  fd_fe_reset(&fe_state, &fe_cfg);
  fd_cdc_reset(&cdc_state);
  fd_tr_reset(&tr_state, &tr_cfg);
  fd_eq_reset(&eq_state, &eq_cfg);
  fd_freq_reset(&foe_state, &foe_cfg);
  fd_framesync_reset(&fs_state, &fs_cfg, &frame_cfg);
  fd_carrier_reset(&cpr_state, &frame_cfg);
  fd_demapper_reset(&dm_state, &frame_cfg);
  fd_pm_datapath_reset();
  queues_clear();
  /* A reset loses every marker and status in flight, and a landing block still inside the slice */
  copies_owed = 0;
  markers_in_flight = 0;
  search_copy_owed = 0;
  events_clear();
}

/* Copy cycle of a commit that control starts for a scan result alone */
void fd_top_scan_copy(void) {
  fd_ctrl_scan_copy(&fd_top_ctrl);
  if (getenv("FD_TOP_TRACE") != NULL)
    printf("top: scan commit copy: CDC_BETA=0x%08x\n", fd_top_ctrl.active[fd_reg_index(0x140)]);
  fd_cdc_prepare(&cdc_state, (int32_t)fd_top_ctrl.active[fd_reg_index(0x140)]);
}

void fd_top_commit_copy(int automatic) {
  if (!automatic) same_header_catch_up(access_cycle);
  copies_owed++;
  if (!automatic && !cycle_mode) fd_ctrl_commit_copy(&fd_top_ctrl);
  /* Optional trace of the active registers each commit copies */
  if (getenv("FD_TOP_TRACE") != NULL) {
    int i;
    printf("top: commit copy%s:", automatic ? " (automatic)" : "");
    for (i = 0; i < FD_CTRL_REGS; i++)
      if (fd_reg_table[i].shadowed)
        printf(" %s=0x%08x", fd_reg_table[i].name, fd_top_ctrl.active[i]);
    printf("\n");
  }
  fd_cdc_prepare(&cdc_state, (int32_t)fd_top_ctrl.active[fd_reg_index(0x140)]);
}

/* Chain ------------------------------------------------------------------- */

/* Status events of the chain, for standalone runs of the sequencer */
/* Repacker inserts: seq of each surplus block, and how many reached the frame synchronizer's
 * output locked with a pilot in them */
static uint8_t insert_marked[FD_SEQ_MOD];
static int64_t inserts;
static int64_t inserts_with_pilot;

static struct {
  int scan_started;
  int scan_done;
  int search_started;
  int search_done;
  int frame_lock;
  int header_found;
  int swap;
  int lane_distance;
  int commit_done;
  int64_t fec_words;
} seen;

static void demapper_stage(const fd_symbol_block_t *in, const fd_tag_t *tag,
                           const fd_frame_tag_t *frame, const fd_frame_cfg_t *frame_cfg) {
  static fd_dm_word_t word;
  int commit_done = 0;
  int payload = 0;
  int pilots = 0;
  int headers = 0;
  uint32_t *words;
  int lsb = 0;
  int lane;
  memset(&word, 0, sizeof(word));
  int gives = fd_demapper_block(&dm_state, in, tag, frame, frame_cfg, &word, &commit_done,
                                &payload, &pilots, &headers);
  if (commit_done) seen.commit_done = 1;
  if (commit_done && cycle_mode) event_push(SEEN_COMMIT_DONE, EVENT_COMMIT_DONE, 0, 0);
  /* The one-shot fields of the active copy clear when the commit ends. The chain ends it early,
   * which no unit can tell, unless a later copy or marker is already on its way. */
  if (commit_done && !cycle_mode) {
    if (markers_in_flight > 0) markers_in_flight--;
    if (markers_in_flight == 0 && copies_owed == 0) fd_ctrl_commit_done(&fd_top_ctrl);
  }
  if (!gives) return;
  seen.fec_words++;
  words = expect_push(FD_TOP_FEC, tag->seq);
  fd_bits_put(words, lsb, 1, (uint64_t)(word.damaged != 0));
  lsb += 1;
  fd_bits_put(words, lsb, fd_lane_w, word.start_lane);
  lsb += fd_lane_w;
  fd_bits_put(words, lsb, 1, (uint64_t)(word.frame_start != 0));
  lsb += 1;
  for (lane = 0; lane < fd_lanes; lane++) fd_bits_put(words, lsb + lane, 1, word.lane_mask[lane] != 0);
  lsb += fd_lanes;
  memset(scratch, 0, sizeof(scratch));
  fd_dm_word_pack_llr(&word, scratch);
  put_part(words, lsb, scratch, fd_llr_block_bits());
}

static void symbol_chain(const fd_symbol_block_t *eq_out, const fd_tag_t *eq_tag) {
  static fd_symbol_block_t foe_out;
  static fd_symbol_block_t fs_out;
  static fd_symbol_block_t cpr_out;
  static fd_error_fb_t error;
  fd_nco_tag_t nco;
  fd_nco_tag_t fs_nco;
  fd_tag_t fs_tag;
  fd_tag_t cpr_tag;
  fd_frame_tag_t fs_frame;
  fd_frame_tag_t cpr_frame;
  fd_freq_fb_t freq;
  int leaves;
  fd_foe_cfg_t foe_cfg;
  fd_fs_cfg_t fs_cfg;
  fd_frame_cfg_t frame_cfg;
  uint32_t *words;
  int lsb;
  int starts;

  fd_ctrl_foe_cfg(&fd_top_ctrl, &foe_cfg);
  fd_ctrl_fs_cfg(&fd_top_ctrl, &fs_cfg);
  fd_ctrl_frame_cfg(&fd_top_ctrl, &frame_cfg);

  /* Frequency offset estimator, and control's copy of a search result */
  memset(&nco, 0, sizeof(nco));
  starts = foe_state.search_starts;
  fd_freq_block(&foe_state, eq_out, eq_tag, &foe_cfg, &foe_out, &nco);
  fd_pm_estimator(nco.freq, foe_state.integrator);
  if (foe_state.status.search_done) {
    if (cycle_mode) {
      event_push(SEEN_SEARCH_DONE, EVENT_SEARCH_DONE, (uint32_t)nco.freq, 0);
    } else if (search_copy_by_slice) {
      search_copy_owed = 1;
      search_copy_entry = expect[FD_TOP_FOE].compared + (uint64_t)expect[FD_TOP_FOE].count;
      search_copy_value = nco.freq;
    } else {
      fd_ctrl_search_done(&fd_top_ctrl, nco.freq);
      fd_freq_copy_seen(&foe_state);
    }
    seen.search_done = 1;
  }
  if (foe_state.status.search_started) {
    if (cycle_mode) event_push(SEEN_SEARCH_DONE, EVENT_SEARCH_STARTED, 0, 0);
    seen.search_started = 1;
  }
  if (foe_state.search_starts != starts) {
    if (cycle_mode) event_push(SEEN_SEARCH_BUSY, EVENT_SEARCH_BUSY, 0, 0);
    else if (!(fd_top_ctrl.shadow[fd_reg_index(0x008)] & 1u)) fd_top_ctrl.search_busy = 1;
  }
  words = expect_push(FD_TOP_FOE, eq_tag->seq);
  lsb = put_tag(words, 0, eq_tag);
  lsb = put_nco(words, lsb, &nco);
  put_symbol_block(words, lsb, &foe_out);

  /* Frame synchronizer */
  memset(&fs_frame, 0, sizeof(fs_frame));
  if (!fd_framesync_block(&fs_state, &foe_out, eq_tag, &nco, &fs_cfg, &frame_cfg, &fs_out, &fs_tag,
                          &fs_nco, &fs_frame))
    return;
  if (insert_marked[fs_tag.seq]) {
    int lane;
    insert_marked[fs_tag.seq] = 0;
    for (lane = 0; lane < fd_lanes && fs_frame.lock; lane++) {
      if (fd_frame_role((fs_frame.index + (uint32_t)lane) % FD_FRAME_LEN, frame_cfg.spacing) == 2) {
        inserts_with_pilot++;
        break;
      }
    }
  }
  if (cycle_mode) {
    if (fs_state.status.same_header) event_push(SEEN_FRAMESYNC, EVENT_SAME_HEADER, 0, 0);
    if (fs_state.status.header_found)
      event_push(SEEN_FRAMESYNC, EVENT_HEADER, (uint32_t)fs_state.status.swap,
                 fs_state.status.lane_distance);
    if (fs_state.status.lock != frame_lock_sent) {
      frame_lock_sent = fs_state.status.lock;
      event_push(SEEN_FRAMESYNC, EVENT_LOCK, (uint32_t)frame_lock_sent, 1);
    }
  } else if (fs_state.status.same_header) {
    if (same_header_by_slice) event_push(SEEN_FRAMESYNC, EVENT_SAME_HEADER, 0, 0);
    else fd_ctrl_same_header(&fd_top_ctrl);
  }
  seen.frame_lock = fs_state.status.lock;
  if (fs_state.status.header_found) {
    seen.header_found = 1;
    seen.swap = fs_state.status.swap;
    seen.lane_distance = fs_state.status.lane_distance;
  }
  words = expect_push(FD_TOP_FS, fs_tag.seq);
  lsb = put_tag(words, 0, &fs_tag);
  lsb = put_nco(words, lsb, &fs_nco);
  lsb = put_frame(words, lsb, &fs_frame);
  put_symbol_block(words, lsb, &fs_out);

  /* Carrier recovery and its feedback */
  memset(&error, 0, sizeof(error));
  memset(&freq, 0, sizeof(freq));
  memset(&cpr_frame, 0, sizeof(cpr_frame));
  leaves = fd_carrier_block(&cpr_state, &fs_out, &fs_tag, &fs_nco, &fs_frame, &frame_cfg, &cpr_out,
                            &cpr_tag, &cpr_frame, &error, &freq);
  if (freq.valid && !freq_feedback_held) {
    words = expect_push(FD_TOP_FREQ, freq.seq);
    memset(scratch, 0, sizeof(scratch));
    fd_freq_fb_pack(&freq, scratch);
    put_part(words, 0, scratch, fd_freq_fb_bits());
    fd_freq_feedback(&foe_state, &freq);
  }
  if (!leaves) return;
  if (error.valid) {
    words = expect_push(FD_TOP_ERROR, error.seq);
    memset(scratch, 0, sizeof(scratch));
    fd_error_fb_pack(&error, scratch);
    put_part(words, 0, scratch, fd_error_fb_bits());
    fd_eq_error(&eq_state, &error);
  }
  fd_pm_tap(&cpr_out, &cpr_tag, &cpr_frame, &cpr_state.pilots, cpr_state.status.slip_x,
            cpr_state.status.slip_y);
  if (cycle_mode && (cpr_state.status.slip_x || cpr_state.status.slip_y))
    event_push(SEEN_SLIP, EVENT_SLIP,
               (uint32_t)(cpr_state.status.slip_x != 0) | (cpr_state.status.slip_y ? 2u : 0u), 0);
  words = expect_push(FD_TOP_CPR, cpr_tag.seq);
  lsb = put_tag(words, 0, &cpr_tag);
  lsb = put_frame(words, lsb, &cpr_frame);
  put_symbol_block(words, lsb, &cpr_out);

  /* Demapper */
  demapper_stage(&cpr_out, &cpr_tag, &cpr_frame, &frame_cfg);
}

static void timing_output(const fd_tr_output_t *out) {
  static fd_symbol_block_t eq_out;
  fd_tag_t eq_tag;
  fd_centroid_fb_t centroid;
  fd_eq_cfg_t eq_cfg;
  uint32_t *words;
  int lsb;

  words = expect_push(FD_TOP_TR, out->tag.seq);
  lsb = put_tag(words, 0, &out->tag);
  lsb = put_sample_block(words, lsb, &out->block);
  memset(scratch, 0, sizeof(scratch));
  fd_centre_shift_pack(&out->centre, scratch);
  put_part(words, lsb, scratch, fd_centre_shift_bits());

  fd_ctrl_eq_cfg(&fd_top_ctrl, &eq_cfg);
  memset(&centroid, 0, sizeof(centroid));
  fd_eq_block(&eq_state, &eq_cfg, &out->block, &out->tag, &out->centre, &eq_out, &eq_tag, &centroid);
  words = expect_push(FD_TOP_EQ, eq_tag.seq);
  lsb = put_tag(words, 0, &eq_tag);
  put_symbol_block(words, lsb, &eq_out);
  if (centroid.valid) {
    words = expect_push(FD_TOP_CENTROID, centroid.seq);
    memset(scratch, 0, sizeof(scratch));
    fd_centroid_fb_pack(&centroid, scratch);
    put_part(words, 0, scratch, fd_centroid_fb_bits());
    fd_tr_centroid(&tr_state, &centroid);
  }
  symbol_chain(&eq_out, &eq_tag);
}

void fd_top_adc_block(const fd_adc_block_t *block, int commit) {
  static fd_sample_block_t fe_out;
  static fd_cdc_bins_t bins;
  fd_tag_t fe_tag;
  fd_tone_fb_t tone;
  fd_fe_cfg_t fe_cfg;
  fd_cdc_cfg_t cdc_cfg;
  uint32_t *words;
  int lsb;
  int slot;

  /* A marker with no copy of ours belongs to a commit that control started for a pending
   * same-header reload. Such a commit copies nothing but the reload, so it is served here,
   * before the marked block loads the units. */
  if (commit) {
    markers_in_flight++;
    if (copies_owed > 0) {
      copies_owed--;
    } else if (cycle_mode) {
      fd_model_error("top: marked block without a commit copy");
    } else {
      same_header_catch_up(now_cycle);
      if (fd_top_ctrl.reload_pending) fd_ctrl_reload_copy(&fd_top_ctrl);
    }
  }
  fd_ctrl_fe_cfg(&fd_top_ctrl, &fe_cfg);
  fd_fe_block(&fe_state, &fe_cfg, block, commit, &fe_out, &fe_tag);
  if (cycle_mode) event_push(SEEN_BLOCK, EVENT_BLOCK, fe_state.status.power, 0);
  words = expect_push(FD_TOP_FE, fe_tag.seq);
  lsb = put_tag(words, 0, &fe_tag);
  put_sample_block(words, lsb, &fe_out);

  if (cdc_count == CDC_FIFO) {
    fd_model_error("top: compensator output FIFO overflows");
    return;
  }
  slot = (cdc_head + cdc_count) % CDC_FIFO;
  memset(&tone, 0, sizeof(tone));
  fd_cdc_block(&cdc_state, &fe_out, &fe_tag, &cdc_block[slot], &cdc_tag[slot], &tone, &bins);
  cdc_count++;
  fd_ctrl_cdc_cfg(&fd_top_ctrl, &cdc_cfg);
  fd_cdc_scan_block(&cdc_state, &cdc_cfg, &fe_tag, &bins);
  if (cdc_state.scan.started) {
    if (cycle_mode) event_push(SEEN_SCAN_DONE, EVENT_SCAN_STARTED, 0, 0);
    seen.scan_started = 1;
  }
  if (cdc_state.scan.done) {
    seen.scan_done = 1;
    if (cycle_mode) event_push(SEEN_SCAN_DONE, EVENT_SCAN_DONE, (uint32_t)cdc_state.scan.beta, 0);
    else fd_ctrl_scan_done(&fd_top_ctrl, (uint32_t)cdc_state.scan.beta);
    /* The monitor registers scan_beta at the end of the cycle before control sees scan_done */
    fd_pm_scan_result((uint32_t)cdc_state.scan.beta, now_cycle + SEEN_SCAN_DONE - 1);
  }
  words = expect_push(FD_TOP_CDC, cdc_tag[slot].seq);
  lsb = put_tag(words, 0, &cdc_tag[slot]);
  put_sample_block(words, lsb, &cdc_block[slot]);
  if (tone.valid) {
    words = expect_push(FD_TOP_TONE, tone.seq);
    memset(scratch, 0, sizeof(scratch));
    fd_tone_fb_pack(&tone, scratch);
    put_part(words, 0, scratch, fd_tone_fb_bits());
    fd_tr_tone(&tr_state, &tone);
  }
}

void fd_top_timing_cycle(int valid) {
  static fd_tr_output_t out;
  fd_tr_cfg_t tr_cfg;
  if (!valid) {
    if (fd_tr_idle(&tr_state, &out)) {
      insert_marked[out.tag.seq] = 1;
      inserts++;
      timing_output(&out);
    }
    return;
  }
  if (cdc_count == 0) {
    fd_model_error("top: timing recovery input valid with no compensator block expected");
    return;
  }
  fd_ctrl_tr_cfg(&fd_top_ctrl, &tr_cfg);
  if (fd_tr_block(&tr_state, &tr_cfg, &cdc_block[cdc_head], &cdc_tag[cdc_head], &out))
    timing_output(&out);
  cdc_head = (cdc_head + 1) % CDC_FIFO;
  cdc_count--;
}

/* Comparison ---------------------------------------------------------------- */

int fd_top_pending(int boundary) { return expect[boundary].count; }

uint64_t fd_top_compared(int boundary) { return expect[boundary].compared; }

int fd_top_compare(int boundary, const uint32_t *words) {
  expect_queue_t *queue = &expect[boundary];
  const uint32_t *expected;
  int width = fd_top_width(boundary);
  int bit;
  int first = -1;
  int differ = 0;
  if (queue->count == 0) {
    printf("top: %s holds a valid value that the model did not expect\n",
           fd_top_boundary_name[boundary]);
    return 2;
  }
  expected = queue->words + (size_t)queue->head * (size_t)queue->word_count;
  for (bit = 0; bit < width; bit++) {
    if (fd_bits_get(expected, bit, 1) != fd_bits_get(words, bit, 1)) {
      if (first < 0) first = bit;
      differ++;
    }
  }
  if (differ) {
    int tag_lsb = (boundary == FD_TOP_TONE || boundary == FD_TOP_CENTROID ||
                   boundary == FD_TOP_ERROR || boundary == FD_TOP_FREQ || boundary == FD_TOP_FEC)
                      ? -1
                      : 0;
    printf("top: %s differs from the model on block seq %u (%d bits differ, first at bit %d of %d)",
           fd_top_boundary_name[boundary], queue->seq[queue->head], differ, first, width);
    if (tag_lsb == 0)
      printf(", tag expected 0x%03x seen 0x%03x", (unsigned)fd_bits_get(expected, 0, tag_bits()),
             (unsigned)fd_bits_get(words, 0, tag_bits()));
    printf("\n");
  }
  if (boundary == FD_TOP_FOE && search_copy_owed && queue->compared == search_copy_entry) {
    search_copy_owed = 0;
    search_copy_presented = 1;
  }
  queue->head = (queue->head + 1) % EXPECT_DEPTH;
  queue->count--;
  queue->compared++;
  return differ ? 1 : 0;
}

/* DPI-C entry points ------------------------------------------------------ */

int fd_top_dpi_init(int lanes) {
  if (fd_set_lanes(lanes) != 0) return -1;
  search_copy_by_slice = 1;
  same_header_by_slice = 1;
  search_copy_presented = 0;
  fd_top_ctrl_reset();
  fd_top_datapath_reset();
  return 0;
}

int fd_top_dpi_errors(void) { return fd_model_errors; }

int fd_top_dpi_width(int boundary) { return fd_top_width(boundary); }

enum { HELD_CTRL_RESET, HELD_DATAPATH_RESET, HELD_COPY, HELD_WRITE, HELD_BLOCK, HELD_TIMING };

static void held_push(int kind, int flag, uint32_t address, uint32_t data, uint32_t strobe);
static void held_push_block(const fd_adc_block_t *block, int commit);

void fd_top_dpi_ctrl_reset(void) {
  held_push(HELD_CTRL_RESET, 0, 0, 0, 0);
  fd_top_ctrl_reset();
}

/* A datapath reset is always followed by the automatic commit of the active registers */
void fd_top_dpi_datapath_reset(void) {
  held_push(HELD_DATAPATH_RESET, 0, 0, 0, 0);
  fd_top_datapath_reset();
  if (!cycle_mode) fd_top_commit_copy(1);
}

/* Cycle by cycle, control starts and ends every commit itself */
void fd_top_dpi_commit_copy(int automatic) {
  if (!cycle_mode) held_push(HELD_COPY, automatic, 0, 0, 0);
  if (!cycle_mode) fd_top_commit_copy(automatic);
}

void fd_top_dpi_commit_done(void) {
  if (!cycle_mode) fd_ctrl_commit_done(&fd_top_ctrl);
}

int fd_top_dpi_read(int address, int *error) {
  uint32_t value;
  same_header_catch_up(access_cycle);
  value = fd_ctrl_read(&fd_top_ctrl, (uint32_t)address, error);
  if (cycle_mode && ((address & 0xFFC) == 0x040 || (address & 0xFFC) == 0x300))
    value = status_register((uint32_t)address & 0xFFCu, value);
  return (int)value;
}

/* The testbench reports a write after its access phase. Cycle by cycle the write waits for the
 * control cycle of that access phase, which the model has not run yet. */
int fd_top_dpi_write(int address, int data, int strobe) {
  same_header_catch_up(access_cycle);
  if (!cycle_mode) held_push(HELD_WRITE, 0, (uint32_t)address, (uint32_t)data, (uint32_t)strobe);
  if (!cycle_mode)
    return fd_ctrl_write(&fd_top_ctrl, (uint32_t)address, (uint32_t)data, (uint32_t)strobe);
  fd_ctrl_write_hold(&fd_top_ctrl, (uint32_t)address, (uint32_t)data, (uint32_t)strobe);
  return fd_ctrl_write_error((uint32_t)address);
}

int fd_top_dpi_reg_count(void) { return FD_CTRL_REGS; }

void fd_top_dpi_reg_info(int index, int *offset, int *access, int *reset, int *mask, int *shadowed) {
  *offset = (int)fd_reg_table[index].offset;
  *access = fd_reg_table[index].access;
  *reset = (int)fd_reg_reset(index);
  *mask = (int)fd_reg_table[index].mask;
  *shadowed = fd_reg_table[index].shadowed;
}

int fd_top_dpi_clamp(int offset, int value) {
  return (int)fd_ctrl_clamp((uint32_t)offset, (uint32_t)value);
}

void fd_top_dpi_set_status(int status) { fd_top_ctrl.status = (uint32_t)status; }

void fd_top_dpi_irq_set(int bit) { fd_top_ctrl.irq_status |= 1u << bit; }

int fd_top_dpi_irq_status(void) { return (int)fd_top_ctrl.irq_status; }

int fd_top_dpi_los(void) { return fd_top_ctrl.los; }

int fd_top_dpi_los_block(int power) {
  int change = fd_ctrl_los_block(&fd_top_ctrl, (uint32_t)power);
  if (getenv("FD_TOP_TRACE") != NULL)
    printf("top: loss-of-signal block power %u run %u los %d\n", (uint32_t)power,
           fd_top_ctrl.los_run, fd_top_ctrl.los);
  return change;
}

int fd_top_dpi_los_idle(void) { return fd_ctrl_los_idle(&fd_top_ctrl); }

void fd_top_dpi_adc_block(const svBitVecVal *xi, const svBitVecVal *xq, const svBitVecVal *yi,
                          const svBitVecVal *yq, int commit) {
  static fd_adc_block_t block;
  fd_adc_vec_unpack(xi, block.xi);
  fd_adc_vec_unpack(xq, block.xq);
  fd_adc_vec_unpack(yi, block.yi);
  fd_adc_vec_unpack(yq, block.yq);
  held_push_block(&block, commit);
  fd_top_adc_block(&block, commit);
}

void fd_top_dpi_timing_cycle(int valid) {
  held_push(HELD_TIMING, valid, 0, 0, 0);
  fd_top_timing_cycle(valid);
}

int fd_top_dpi_compare(int boundary, const svBitVecVal *value) {
  return fd_top_compare(boundary, value);
}

int fd_top_dpi_pending(int boundary) { return fd_top_pending(boundary); }

long long fd_top_dpi_compared(int boundary) { return (long long)fd_top_compared(boundary); }

/* Standalone runs ------------------------------------------------------------ */

int fd_top_pop(int boundary, uint32_t *words) {
  expect_queue_t *queue = &expect[boundary];
  if (queue->count == 0) return 0;
  if (words != NULL)
    memcpy(words, queue->words + (size_t)queue->head * (size_t)queue->word_count,
           sizeof(uint32_t) * (size_t)queue->word_count);
  queue->head = (queue->head + 1) % EXPECT_DEPTH;
  queue->count--;
  return 1;
}

void fd_top_units(fd_top_units_t *units) {
  units->tr = &tr_state;
  units->eq = &eq_state;
  units->foe = &foe_state;
  units->fs = &fs_state;
  units->cpr = &cpr_state;
  units->dm = &dm_state;
}

/* Frequency search state of the chained estimator */
int fd_top_dpi_search_blocks(void) { return fd_freq_search_blocks(); }

int fd_top_dpi_search_starts(void) { return foe_state.search_starts; }

int fd_top_dpi_search_landings(void) { return foe_state.search_landings; }

int fd_top_dpi_search_running(void) { return foe_state.search_running; }

int fd_top_dpi_search_result(void) { return foe_state.search_result; }

int fd_top_dpi_search_coarse_word(void) { return foe_state.search_coarse_word; }

int fd_top_dpi_foe_freq(void) { return (int)foe_state.status.freq; }

int fd_top_dpi_search_pending_loads(void) { return foe_state.pending_loads; }

int fd_top_dpi_search_landed(void) { return foe_state.landed_result; }

/* 1 once, in the cycle in which the slice presents the landing block at the estimator's output */
int fd_top_dpi_search_presented(void) {
  int presented = search_copy_presented;
  search_copy_presented = 0;
  return presented;
}

/* Control's copy of the presented result, made after the APB accesses of its cycle so that the
 * result wins over a write or commit copy in the same cycle. A search that has started since
 * keeps the busy flag. */
void fd_top_dpi_search_copy(void) {
  fd_ctrl_search_done(&fd_top_ctrl, search_copy_value);
  if (foe_state.search_running && !(fd_top_ctrl.shadow[fd_reg_index(0x008)] & 1u))
    fd_top_ctrl.search_busy = 1;
  fd_freq_copy_seen(&foe_state);
}

/* Feedback the testbench drives in place of carrier recovery's own. The chain runs ahead of
 * the slice, so results it has made but the slice has not sent yet are withdrawn, both the
 * expectations and their pending entries in the estimator's buffer. */
void fd_top_dpi_freq_hold(int on) {
  expect_queue_t *queue = &expect[FD_TOP_FREQ];
  freq_feedback_held = on;
  if (!on) return;
  for (int i = 0; i < queue->count; i++) {
    uint32_t target = fd_seq_add(queue->seq[(queue->head + i) % EXPECT_DEPTH], fd_delay_freq());
    int slot = (int)(target & (uint32_t)(foe_state.fb_depth - 1));
    if (foe_state.fb_pending[slot] && foe_state.fb_seq[slot] == target) foe_state.fb_pending[slot] = 0;
  }
  queue->count = 0;
}

void fd_top_dpi_freq_inject(int seq, int error) {
  fd_freq_fb_t freq;
  uint32_t *words;
  memset(&freq, 0, sizeof(freq));
  freq.valid = 1;
  freq.seq = (uint32_t)seq & (FD_SEQ_MOD - 1);
  freq.error = (int32_t)fd_wrap(error, 24);
  words = expect_push(FD_TOP_FREQ, freq.seq);
  memset(scratch, 0, sizeof(scratch));
  fd_freq_fb_pack(&freq, scratch);
  put_part(words, 0, scratch, fd_freq_fb_bits());
  fd_freq_feedback(&foe_state, &freq);
}

/* Dispersion scan state of the chained compensator and control's request */
int fd_top_dpi_scan_starts(void) { return cdc_state.scan.starts; }

int fd_top_dpi_scan_reports(void) { return cdc_state.scan.reports; }

int fd_top_dpi_scan_running(void) { return cdc_state.scan.running; }

int fd_top_dpi_scan_beta(void) { return cdc_state.scan.beta; }

int fd_top_dpi_scan_coarse_winner(void) { return cdc_state.scan.coarse_winner; }

int fd_top_dpi_scan_pending(void) { return fd_top_ctrl.scan_pending; }

void fd_top_dpi_scan_copy(void) { fd_top_scan_copy(); }

int fd_top_dpi_eq_header_reloads(void) { return (int)eq_state.header_reloads; }

int fd_top_dpi_eq_header_reload_seq(void) { return (int)eq_state.header_reload_seq; }

int fd_top_dpi_active(int offset) { return (int)fd_top_ctrl.active[fd_reg_index((uint32_t)offset)]; }

/* Acquisition sequencer ------------------------------------------------------ */

/* Copy cycle of a commit in standalone runs. The automatic commit's copy was made with the
 * datapath reset. A commit for COMMIT_PENDING copies
 * every shadow, one for the scan flag alone only CDC_BETA, and one for the reload flag alone is
 * served on its marked block. */
void fd_top_dpi_acq_copy(int automatic) {
  int scan = fd_top_ctrl.scan_pending;
  if (automatic) {
    fd_ctrl_acq_copy(&fd_top_ctrl, 0);
    return;
  }
  if (fd_top_ctrl.status & 2u) fd_top_commit_copy(0);
  else if (scan) fd_top_scan_copy();
  fd_ctrl_acq_copy(&fd_top_ctrl, scan);
}

int fd_top_dpi_acq_status(void) { return (int)fd_ctrl_acq_status(&fd_top_ctrl); }

int fd_top_dpi_acq_restarts(void) { return (int)fd_ctrl_acq_restarts(&fd_top_ctrl); }

/* The step's timeout count, which no register shows */
int fd_top_dpi_acq_timeout_blocks(void) { return (int)fd_top_ctrl.acq_timeout_blocks; }

int fd_top_dpi_shadow(int offset) { return (int)fd_top_ctrl.shadow[fd_reg_index((uint32_t)offset)]; }

/* Control cycle by cycle ----------------------------------------------------- */

void fd_top_dpi_cycle_mode(int on) { cycle_mode = on; }

/* Cycle of the testbench's clock, before the chain takes the units' outputs of that cycle */
void fd_top_dpi_now(long long cycle) { now_cycle = (int64_t)cycle; }

/* Cycle of the access phase of the APB access that the testbench reports next */
void fd_top_dpi_access(long long cycle) { access_cycle = (int64_t)cycle; }

/* First cycle in which control's synchronized rst_n is high */
void fd_top_dpi_ctrl_start(long long cycle) { ctrl_first_cycle = (int64_t)cycle; }

/* One control cycle. Returns bit 0 when a commit copies at its end (ctrl_cdc_prepare high in the
 * next cycle), bit 1 when the block accepted in it is the marked block and bit 2 when a commit
 * ends at its end. */
int fd_top_dpi_ctrl_cycle(long long cycle, int accepted, int los, int los_set) {
  fd_ctrl_inputs_t in;
  fd_ctrl_outputs_t out;
  int soft_before = (int)(fd_top_ctrl.shadow[fd_reg_index(0x008)] & 1u);
  int result = 0;
  if ((int64_t)cycle < ctrl_first_cycle) return 0;
  ctrl_last_cycle = (int64_t)cycle;
  memset(&in, 0, sizeof(in));
  in.accepted = accepted;
  in.los = los;
  in.los_set = los_set;
  while (event_count > 0 && events[event_head].due <= (int64_t)cycle) {
    const ctrl_event_t *event = &events[event_head];
    if (event->due < (int64_t)cycle)
      fd_model_error("top: control status of cycle %lld taken late", (long long)event->due);
    switch (event->kind) {
      case EVENT_BLOCK:
        in.block = 1;
        in.power = event->value;
        break;
      case EVENT_SCAN_STARTED: in.scan_started = 1; break;
      case EVENT_SCAN_DONE:
        in.scan_done = 1;
        in.scan_beta = event->value;
        break;
      case EVENT_SEARCH_BUSY: in.search_busy = 1; break;
      case EVENT_SEARCH_STARTED: in.search_started = 1; break;
      case EVENT_SEARCH_DONE:
        in.search_done = 1;
        in.freq = event->value;
        break;
      case EVENT_SAME_HEADER: in.same_header = 1; break;
      case EVENT_HEADER:
        in.header_found = 1;
        swap_seen = (int)event->value;
        lane_distance_seen = event->extra;
        break;
      case EVENT_LOCK:
        frame_lock_seen = (int)event->value;
        if (event->extra && event->value) in.locked_event = 1;
        if (event->extra && !event->value) in.unlocked_event = 1;
        break;
      case EVENT_COMMIT_DONE: in.commit_done = 1; break;
      case EVENT_SLIP:
        in.slip_x = (int)(event->value & 1u);
        in.slip_y = (int)((event->value >> 1) & 1u);
        break;
      default: break;
    }
    event_head = (event_head + 1) % EVENT_DEPTH;
    event_count--;
  }
  in.frame_lock = frame_lock_seen;
  in.swap = swap_seen;
  in.lane_distance = lane_distance_seen;

  fd_ctrl_cycle(&fd_top_ctrl, &in, &out);
  if (in.search_done) fd_freq_copy_seen(&foe_state);

  /* Control registers no unit event at the end of a cycle in which SOFT_RESET reads 1, so of the
   * status sent from the write's cycle w on only that of w itself, seen in w + 1, is kept. The
   * units send their reset status from w + 1, and a lock still high then falls in w + 2 without
   * an unlocked event. */
  if (!soft_before && (fd_top_ctrl.shadow[fd_reg_index(0x008)] & 1u)) {
    int64_t cut = (int64_t)cycle + 1;
    int kept = 0;
    int lock_kept = frame_lock_seen;
    int i;
    for (i = 0; i < event_count; i++) {
      ctrl_event_t event = events[(event_head + i) % EVENT_DEPTH];
      if (event.due > cut) continue;
      if (event.kind == EVENT_LOCK) lock_kept = (int)event.value;
      events[(event_head + kept++) % EVENT_DEPTH] = event;
    }
    event_count = kept;
    if (lock_kept) {
      int64_t saved = now_cycle;
      now_cycle = cut;
      event_push(1, EVENT_LOCK, 0, 0);
      now_cycle = saved;
    }
    frame_lock_sent = 0;
    events_cut = cut;
  }

  if (out.copy) {
    result |= 1;
    fd_top_commit_copy(out.automatic);
  }
  if (out.marked) {
    result |= 2;
    marked_cycle[marked_next] = (int64_t)cycle;
    marked_next = (marked_next + 1) % MARKED_DEPTH;
  }
  if (out.done) result |= 4;
  return result;
}

/* Cycle in which control sees the first queued status of a kind, with a given value unless
 * value is negative, or -1 */
long long fd_top_dpi_event_cycle(int kind, int value) {
  int i;
  for (i = 0; i < event_count; i++) {
    const ctrl_event_t *event = &events[(event_head + i) % EVENT_DEPTH];
    if (event->kind == kind && (value < 0 || event->value == (uint32_t)value))
      return (long long)event->due;
  }
  return -1;
}

/* Whether the block accepted in a cycle is a marked block */
int fd_top_dpi_marked(long long cycle) {
  int i;
  for (i = 0; i < MARKED_DEPTH; i++)
    if (marked_cycle[i] == (int64_t)cycle) return 1;
  return 0;
}

/* Whether the demapper's commit_done pulse is due in a cycle, so that control sees it in the
 * next, for the testbench's check of the pulse */
int fd_top_dpi_commit_done_due(long long cycle) {
  int i;
  for (i = 0; i < event_count; i++) {
    const ctrl_event_t *event = &events[(event_head + i) % EVENT_DEPTH];
    if (event->kind == EVENT_COMMIT_DONE && event->due == (int64_t)cycle + 1) return 1;
  }
  return 0;
}

/* Cycle at which control sees the end of the running commit, or -1 when not known yet */
long long fd_top_dpi_commit_done_cycle(void) {
  int i;
  if (fd_top_ctrl.commit_state != FD_COMMIT_MARKED) return -1;
  for (i = 0; i < event_count; i++) {
    const ctrl_event_t *event = &events[(event_head + i) % EVENT_DEPTH];
    if (event->kind == EVENT_COMMIT_DONE) return (long long)event->due;
  }
  return -1;
}

/* Sequencer state the directed tests wait on */
int fd_top_dpi_acq_requested(void) { return fd_top_ctrl.acq_requested; }

int fd_top_dpi_commit_state(void) { return fd_top_ctrl.commit_state; }

int fd_top_dpi_reload_pending(void) {
  same_header_catch_up(now_cycle);
  return fd_top_ctrl.reload_pending;
}

/* Cycle at which control sees the oldest same-header report the chain has made, or -1 */
long long fd_top_dpi_same_header_cycle(void) {
  int i;
  for (i = 0; i < event_count; i++) {
    const ctrl_event_t *event = &events[(event_head + i) % EVENT_DEPTH];
    if (event->kind == EVENT_SAME_HEADER) return (long long)event->due;
  }
  return -1;
}

/* Standalone acquisition ------------------------------------------------------
 * Control's cycle without a simulator, one call per cycle. A commit copies in the first cycle in
 * which control is free and has a reason, its marker goes on the first block accepted once the
 * compensator has had its prepare time, and it ends when the marked block leaves the demapper.
 * The latencies between units are those of the model, not of the RTL. */

static int standalone_running;
static int standalone_marker_owed;
static int standalone_prepare_left;
static int standalone_los;

void fd_top_standalone_reset(void) {
  search_copy_by_slice = 0;
  fd_top_ctrl_reset();
  fd_top_datapath_reset();
  fd_top_commit_copy(1);
  fd_ctrl_acq_copy(&fd_top_ctrl, 0);
  memset(&seen, 0, sizeof(seen));
  standalone_running = 1;
  standalone_marker_owed = 1;
  standalone_prepare_left = fd_lanes + 8;
  standalone_los = fd_top_ctrl.los;
}

static fd_top_fec_hook_t standalone_fec_hook;

void fd_top_standalone_fec(fd_top_fec_hook_t hook) { standalone_fec_hook = hook; }

static void standalone_drain(void) {
  static uint32_t words[4096];
  int b;
  for (b = 0; b < FD_TOP_BOUNDARIES; b++) {
    int keep = b == FD_TOP_FEC && standalone_fec_hook != NULL;
    while (fd_top_pop(b, keep ? words : NULL))
      if (keep) standalone_fec_hook(words);
  }
  fd_pm_discard();
}

void fd_top_standalone_cycle(const fd_adc_block_t *block, fd_top_standalone_t *out) {
  fd_acq_inputs_t in;
  int commit = 0;
  int los_before = fd_top_ctrl.los;

  /* A commit starts when control is free */
  if (!standalone_running &&
      ((fd_top_ctrl.status & 2u) || fd_top_ctrl.scan_pending || fd_top_ctrl.reload_pending)) {
    int pending = (fd_top_ctrl.status & 2u) != 0;
    if (pending || fd_top_ctrl.scan_pending) {
      fd_top_dpi_acq_copy(0);
    } else {
      fd_ctrl_acq_copy(&fd_top_ctrl, 0);
    }
    standalone_running = 1;
    standalone_marker_owed = 1;
    standalone_prepare_left = fd_lanes + 8;
  }
  if (standalone_prepare_left > 0) standalone_prepare_left--;

  seen.scan_started = 0;
  seen.scan_done = 0;
  seen.search_started = 0;
  seen.search_done = 0;
  seen.header_found = 0;
  seen.commit_done = 0;
  if (block != NULL) {
    if (standalone_marker_owed && standalone_prepare_left == 0) {
      commit = 1;
      standalone_marker_owed = 0;
    }
    fd_top_adc_block(block, commit);
    fd_top_timing_cycle(1);
    fd_ctrl_los_block(&fd_top_ctrl, fe_state.status.power);
  } else {
    fd_top_timing_cycle(0);
    fd_ctrl_los_idle(&fd_top_ctrl);
  }
  standalone_drain();

  memset(&in, 0, sizeof(in));
  in.block = block != NULL;
  in.los = los_before;
  in.los_set = fd_top_ctrl.los && !los_before;
  in.commit_done = seen.commit_done && standalone_running && !standalone_marker_owed;
  in.frame_lock = seen.frame_lock;
  in.header_found = seen.header_found;
  in.swap = seen.swap;
  in.lane_distance = seen.lane_distance;
  in.scan_started = seen.scan_started;
  in.scan_done = seen.scan_done;
  in.search_started = seen.search_started;
  in.search_done = seen.search_done;
  fd_ctrl_acq_cycle(&fd_top_ctrl, &in);
  if (in.commit_done) {
    fd_ctrl_commit_done(&fd_top_ctrl);
    fd_ctrl_acq_commit_done(&fd_top_ctrl);
    fd_top_ctrl.irq_status |= 1u << FD_IRQ_COMMIT_DONE;
    standalone_running = 0;
  }

  out->step = fd_top_ctrl.acq_step;
  out->frame_lock = seen.frame_lock;
  out->fec_words = seen.fec_words;
  out->timeouts = (int)fd_top_ctrl.acq_timeouts;
  out->los_restarts = (int)fd_top_ctrl.acq_los_restarts;
  out->irq_status = fd_top_ctrl.irq_status;
}

/* Repacker inserts so far, and those whose block held a pilot at the frame synchronizer */
long long fd_top_dpi_inserts(void) { return (long long)inserts; }

long long fd_top_dpi_inserts_pilot(void) { return (long long)inserts_with_pilot; }

/* Hits and the held-configuration reference --------------------------------------------------
 * On a channel where every configuration of a reconfiguration run is error-free on its own,
 * every bit error of the run outside the guard around a landing is a hit. The run's own errors
 * are kept symbol by symbol while the FEC checker runs on the slice's output.
 *
 * The testbench also records every call that drives the chained model from a reset on. At the
 * end the log is replayed once per landing as a diagnostic that names the first symbol in which
 * the run and the configuration held alone differ. The replay follows the run call by call, so
 * it is bit-identical with it, up to a point a given number of frames before the call that
 * announced the landing. There it writes the landing's configuration and commits it at once, and
 * from then on it leaves out the sequence's own writes, copies and markers, holding that
 * configuration to the end. The first configuration's replay leaves nothing out and must
 * reproduce the run's bit errors exactly, which shows that the log is whole. */

typedef struct {
  uint8_t kind;
  uint8_t flag;
  uint8_t sequence;
  uint32_t address;
  uint32_t data;
  uint32_t strobe;
} held_event_t;

typedef struct {
  int64_t frame;
  uint32_t format;
  uint32_t cpr;
  uint32_t beta;
  int64_t front;
  size_t event;
  size_t block;
} held_landing_t;

typedef struct {
  int64_t n;
  int pol;
  unsigned errors;
} held_error_t;

#define HELD_LANDINGS 64

static held_event_t *held_events;
static size_t held_count;
static size_t held_capacity;
static int8_t *held_samples;
static size_t held_blocks;
static size_t held_block_capacity;
static int held_recording;
static int held_in_sequence;
static int held_lead = 1;
static held_landing_t held_landings[HELD_LANDINGS];
static int held_landing_count;
static int held_flagged[HELD_LANDINGS];
static held_error_t *held_main;
static size_t held_main_count;
static size_t held_main_capacity;
static int64_t held_main_first;
static int64_t held_main_last;
static uint8_t *held_mask[2];
static uint8_t *held_seen;
static int64_t held_size;

static void held_push(int kind, int flag, uint32_t address, uint32_t data, uint32_t strobe) {
  held_event_t *event;
  if (!held_recording) return;
  if (held_count == held_capacity) {
    held_capacity = held_capacity ? 2 * held_capacity : 1 << 16;
    held_events = (held_event_t *)realloc(held_events, held_capacity * sizeof(held_event_t));
  }
  event = &held_events[held_count++];
  event->kind = (uint8_t)kind;
  event->flag = (uint8_t)flag;
  event->sequence = (uint8_t)held_in_sequence;
  event->address = address;
  event->data = data;
  event->strobe = strobe;
}

static void held_push_block(const fd_adc_block_t *block, int commit) {
  int8_t *samples;
  if (!held_recording) return;
  if (held_blocks == held_block_capacity) {
    held_block_capacity = held_block_capacity ? 2 * held_block_capacity : 1 << 14;
    held_samples = (int8_t *)realloc(held_samples, held_block_capacity * 4 * (size_t)fd_spb);
  }
  samples = held_samples + held_blocks * 4 * (size_t)fd_spb;
  memcpy(samples, block->xi, (size_t)fd_spb);
  memcpy(samples + fd_spb, block->xq, (size_t)fd_spb);
  memcpy(samples + 2 * fd_spb, block->yi, (size_t)fd_spb);
  memcpy(samples + 3 * fd_spb, block->yq, (size_t)fd_spb);
  held_blocks++;
  held_push(HELD_BLOCK, commit, 0, 0, 0);
  /* The marked block after a landing's call carries its switch into the front units */
  if (commit && held_landing_count > 0 && held_landings[held_landing_count - 1].front < 0)
    held_landings[held_landing_count - 1].front = fd_channel_tx_payload_count();
}

/* The same calls for drivers without a simulator */
void fd_top_held_reset(void) {
  fd_top_dpi_ctrl_reset();
  fd_top_dpi_datapath_reset();
}

void fd_top_held_adc_block(const fd_adc_block_t *block, int commit) {
  held_push_block(block, commit);
  fd_top_adc_block(block, commit);
}

void fd_top_held_timing_cycle(int valid) { fd_top_dpi_timing_cycle(valid); }

void fd_top_held_write(uint32_t address, uint32_t data) { fd_top_dpi_write((int)address, (int)data, 0xF); }

void fd_top_held_commit_copy(void) { fd_top_dpi_commit_copy(0); }

/* Recording restarts the log, so it is switched on just before a reset */
void fd_top_dpi_held_record(int on) {
  held_recording = on;
  if (on) {
    held_count = 0;
    held_blocks = 0;
    held_in_sequence = 0;
    held_landing_count = 0;
    held_main_count = 0;
    held_main_first = INT64_MAX;
    held_main_last = -1;
  }
}

/* From here on the writes, copies and markers belong to the sequence under test */
void fd_top_dpi_held_sequence(void) { held_in_sequence = 1; }

/* Frames of input blocks between the replay's own commit and the call that announced the
 * landing */
void fd_top_dpi_held_lead(int frames) { held_lead = frames < 0 ? 0 : frames; }

/* A configuration that applies from the first payload symbol of a transmitted frame, or from the
 * start for frame -1. The call comes before the sequence writes the configuration. */
void fd_top_dpi_held_landing(long long frame, int format, int cpr, int beta) {
  held_landing_t *landing;
  if (held_landing_count == HELD_LANDINGS) {
    fd_model_error("top: more than %d configurations in the held reference", HELD_LANDINGS);
    return;
  }
  landing = &held_landings[held_landing_count++];
  landing->frame = (int64_t)frame;
  landing->format = (uint32_t)format;
  landing->cpr = (uint32_t)cpr;
  landing->beta = (uint32_t)beta;
  landing->front = frame < 0 ? 0 : -1;
  landing->event = held_count;
  landing->block = held_blocks;
}

static void held_main_symbol(int64_t n, int pol, unsigned errors) {
  if (n < held_main_first) held_main_first = n;
  if (n > held_main_last) held_main_last = n;
  if (errors == 0) return;
  if (held_main_count == held_main_capacity) {
    held_main_capacity = held_main_capacity ? 2 * held_main_capacity : 1024;
    held_main = (held_error_t *)realloc(held_main, held_main_capacity * sizeof(held_error_t));
  }
  held_main[held_main_count].n = n;
  held_main[held_main_count].pol = pol;
  held_main[held_main_count].errors = errors;
  held_main_count++;
}

/* The run's own bit errors are kept while the FEC checker runs on the slice's output */
void fd_top_dpi_held_main(int on) { fd_fec_check_set_symbol_hook(on ? held_main_symbol : NULL); }

static void held_replay_symbol(int64_t n, int pol, unsigned errors) {
  if (n < 0 || n >= held_size) return;
  held_seen[n] |= (uint8_t)(1u << pol);
  held_mask[pol][n] = (uint8_t)errors;
}

static void held_fec(const uint32_t *words) {
  static uint32_t llr[FD_LANES_MAX * 2 * FD_LLR_FIELDS * FD_LLR_W / 32 + 2];
  static uint32_t mask[FD_LANES_MAX / 32 + 1];
  int lsb = 0;
  int damaged;
  int start_lane;
  int frame_start;
  int llr_bits = fd_llr_block_bits();
  memset(llr, 0, sizeof(llr));
  memset(mask, 0, sizeof(mask));
  damaged = (int)fd_bits_get(words, lsb, 1);
  lsb += 1;
  start_lane = (int)fd_bits_get(words, lsb, fd_lane_w);
  lsb += fd_lane_w;
  frame_start = (int)fd_bits_get(words, lsb, 1);
  lsb += 1;
  for (int lane = 0; lane < fd_lanes; lane++) fd_bits_put(mask, lane, 1, fd_bits_get(words, lsb + lane, 1));
  lsb += fd_lanes;
  for (int bit = 0; bit < llr_bits; bit += 32) {
    int chunk = llr_bits - bit < 32 ? llr_bits - bit : 32;
    fd_bits_put(llr, bit, chunk, fd_bits_get(words, lsb + bit, chunk));
  }
  fd_fec_check_word(1, llr, mask, frame_start, start_lane, damaged);
}

static void held_apply(const held_landing_t *held) {
  fd_ctrl_write(&fd_top_ctrl, 0x244, held->format, 0xF);
  fd_ctrl_write(&fd_top_ctrl, 0x250, held->cpr, 0xF);
  fd_ctrl_write(&fd_top_ctrl, 0x140, held->beta, 0xF);
}

/* Event at which a replay takes over: the first event of the block held_lead frames of input
 * blocks before the landing's call. SIZE_MAX replays the run unchanged. */
static size_t held_switch_event(const held_landing_t *held) {
  size_t lead = (size_t)held_lead * (size_t)(FD_FRAME_LEN / fd_lanes);
  size_t target;
  size_t blocks = 0;
  if (held->frame < 0) return (size_t)-1;
  if (lead == 0) return held->event;
  target = held->block > lead ? held->block - lead : 0;
  for (size_t i = 0; i < held->event; i++) {
    if (held_events[i].kind != HELD_BLOCK) continue;
    if (blocks == target) return i;
    blocks++;
  }
  return held->event;
}

/* One replay of the log that switches to a configuration at event switch_at and holds it. Before
 * that point every call is made as in the run. */
static void held_replay(const held_landing_t *held, size_t switch_at) {
  static uint32_t words[4096];
  static fd_adc_block_t block;
  size_t next_block = 0;
  int marker_owed = 0;
  int by_slice = same_header_by_slice;
  same_header_by_slice = 0;
  fd_fec_check_init(fd_lanes);
  fd_fec_check_set_symbol_hook(held_replay_symbol);
  for (size_t i = 0; i < held_count; i++) {
    const held_event_t *event = &held_events[i];
    int held_now = i >= switch_at;
    if (i == switch_at) {
      held_apply(held);
      fd_top_commit_copy(0);
      marker_owed = 1;
    }
    switch (event->kind) {
      case HELD_CTRL_RESET:
        fd_top_ctrl_reset();
        if (held_now) held_apply(held);
        break;
      case HELD_DATAPATH_RESET:
        fd_top_datapath_reset();
        if (!cycle_mode) fd_top_commit_copy(1);
        break;
      case HELD_COPY:
        if (!held_now || !event->sequence) fd_top_commit_copy(event->flag);
        break;
      case HELD_WRITE:
        if (held_now && event->sequence) break;
        fd_ctrl_write(&fd_top_ctrl, event->address, event->data, event->strobe);
        if (held_now && (event->address == 0x244 || event->address == 0x250 || event->address == 0x140))
          held_apply(held);
        break;
      case HELD_BLOCK: {
        const int8_t *samples = held_samples + next_block * 4 * (size_t)fd_spb;
        int commit = event->flag;
        memcpy(block.xi, samples, (size_t)fd_spb);
        memcpy(block.xq, samples + fd_spb, (size_t)fd_spb);
        memcpy(block.yi, samples + 2 * fd_spb, (size_t)fd_spb);
        memcpy(block.yq, samples + 3 * fd_spb, (size_t)fd_spb);
        next_block++;
        if (held_now && event->sequence) commit = 0;
        if (marker_owed) {
          commit = 1;
          marker_owed = 0;
        }
        fd_top_adc_block(&block, commit);
        break;
      }
      case HELD_TIMING:
        fd_top_timing_cycle(event->flag);
        for (int b = 0; b < FD_TOP_BOUNDARIES; b++)
          while (fd_top_pop(b, b == FD_TOP_FEC ? words : NULL))
            if (b == FD_TOP_FEC) held_fec(words);
        fd_pm_discard();
        break;
      default: break;
    }
  }
  same_header_by_slice = by_slice;
  fd_fec_check_set_symbol_hook(NULL);
}

/* Payload stretch of each landing, from guard symbols after its first payload symbol to guard
 * symbols before the next landing's. Returns -1 when a landing's frame has left the channel's
 * record. */
static int held_stretches(int guard, int64_t *start, int64_t *end) {
  int status = 0;
  for (int k = 0; k < held_landing_count; k++) {
    int64_t first = held_landings[k].frame < 0 ? 0 : fd_channel_frame_first_payload(held_landings[k].frame);
    int64_t next = k + 1 < held_landing_count ? fd_channel_frame_first_payload(held_landings[k + 1].frame)
                                              : INT64_MAX;
    if (first < 0 || next < 0) {
      fd_model_error("top: landing frame %lld no longer in the channel's record",
                     (long long)held_landings[k].frame);
      status = -1;
    }
    start[k] = held_landings[k].frame < 0 ? INT64_MIN : first + guard;
    end[k] = k + 1 < held_landing_count ? next - guard : INT64_MAX;
  }
  return status;
}

/* Whether payload symbol n lies in a guard: around the first payload symbol of every landing
 * frame, and around the symbol at which the units ahead of the frame synchronizer switched for a
 * landing that changes the dispersion. The front end, the compensator and timing switch on the
 * marked block, about a frame before the landing, so a dispersion step starts there. */
static int held_in_guard(int64_t n, int guard) {
  for (int k = 1; k < held_landing_count; k++) {
    int64_t first = fd_channel_frame_first_payload(held_landings[k].frame);
    if (n >= first - guard && n < first + guard) return 1;
    if (held_landings[k].beta != held_landings[k - 1].beta && n >= held_landings[k].front - guard &&
        n < held_landings[k].front + guard)
      return 1;
  }
  return 0;
}

/* Bit errors of the run outside the guards, with a line per landing and up to report_limit
 * symbols. An error belongs to the last landing whose frame or dispersion switch came before it. */
long long fd_top_dpi_held_hits(int guard, int report_limit) {
  int64_t start[HELD_LANDINGS];
  int64_t end[HELD_LANDINGS];
  long long hits[HELD_LANDINGS];
  long long in_guard[HELD_LANDINGS];
  long long total = 0;
  int reported = 0;
  if (held_stretches(guard, start, end) != 0) total++;
  memset(held_flagged, 0, sizeof(held_flagged));
  memset(hits, 0, sizeof(hits));
  memset(in_guard, 0, sizeof(in_guard));
  for (size_t e = 0; e < held_main_count; e++) {
    const held_error_t *error = &held_main[e];
    int bits = __builtin_popcount(error->errors);
    int owner = 0;
    int64_t since = error->n;
    for (int k = 1; k < held_landing_count; k++) {
      int64_t first = fd_channel_frame_first_payload(held_landings[k].frame);
      int64_t from = held_landings[k].beta != held_landings[k - 1].beta && held_landings[k].front >= 0
                         ? held_landings[k].front
                         : first;
      if (error->n >= from) {
        owner = k;
        since = error->n - from;
      }
    }
    if (held_in_guard(error->n, guard)) {
      in_guard[owner] += bits;
      continue;
    }
    hits[owner] += bits;
    held_flagged[owner] = 1;
    if (reported++ < report_limit)
      printf("hit: payload symbol %lld pol %d, bits 0x%02x, %lld symbols after landing %d switched\n",
             (long long)error->n, error->pol, error->errors, (long long)since, owner);
  }
  for (int k = 0; k < held_landing_count; k++) {
    printf("hits: landing %d (frame %lld, FRAME_FORMAT 0x%05x FRAME_CPR 0x%04x CDC_BETA %d", k,
           (long long)held_landings[k].frame, held_landings[k].format, held_landings[k].cpr,
           (int32_t)held_landings[k].beta);
    if (k > 0 && held_landings[k].beta != held_landings[k - 1].beta)
      printf(", dispersion from payload symbol %lld", (long long)held_landings[k].front);
    printf("): %lld bit errors outside the guards, %lld inside\n", hits[k], in_guard[k]);
    total += hits[k];
  }
  return total;
}

/* Replays the landings that fd_top_dpi_held_hits flagged and compares over each one's stretch.
 * With any landing flagged the first landing's replay runs too. It is the run itself, and there
 * any difference in either direction fails, over the whole run. Returns those differences. For
 * the other landings it prints a line per landing with the first symbol in which the run has
 * errors that the replay lacks, and up to report_limit of them. A run with no hit replays
 * nothing, because each replay costs as much model time as the run. */
long long fd_top_dpi_held_check(int guard, int report_limit) {
  int64_t start[HELD_LANDINGS];
  int64_t end[HELD_LANDINGS];
  long long failures = 0;
  int reported = 0;
  int any_flagged = 0;
  held_recording = 0;
  held_size = fd_channel_tx_payload_count();
  for (int pol = 0; pol < 2; pol++) held_mask[pol] = (uint8_t *)calloc((size_t)held_size + 1, 1);
  held_seen = (uint8_t *)calloc((size_t)held_size + 1, 1);
  for (int k = 0; k < held_landing_count; k++) {
    int64_t first = held_landings[k].frame < 0 ? 0 : fd_channel_frame_first_payload(held_landings[k].frame);
    int64_t next = k + 1 < held_landing_count ? fd_channel_frame_first_payload(held_landings[k + 1].frame)
                                              : held_size;
    if (first < 0 || next < 0) {
      fd_model_error("top: landing frame %lld no longer in the channel's record",
                     (long long)held_landings[k].frame);
      failures++;
    }
    start[k] = held_landings[k].frame < 0 ? 0 : first + guard;
    end[k] = k + 1 < held_landing_count ? next - guard : held_size;
  }
  for (int k = 0; k < held_landing_count; k++) any_flagged |= held_flagged[k];
  for (int k = 0; k < held_landing_count && any_flagged; k++) {
    const held_landing_t *held = &held_landings[k];
    size_t switch_at = held_switch_event(held);
    long long run_errors = 0;
    long long reference_errors = 0;
    long long hits = 0;
    long long unchecked = 0;
    int64_t first_differing = -1;
    if (switch_at != (size_t)-1 && !held_flagged[k]) continue;
    memset(held_seen, 0, (size_t)held_size + 1);
    for (int pol = 0; pol < 2; pol++) memset(held_mask[pol], 0, (size_t)held_size + 1);
    held_replay(held, switch_at);
    if (switch_at == (size_t)-1) {
      /* The unchanged replay must give the run's errors, symbol for symbol */
      /* Only the symbols that the run's checker saw. The chain runs ahead of the slice, so the
       * replay also decodes symbols that the slice had not delivered when the run ended. */
      long long differ = 0;
      int64_t last = held_main_last < held_size ? held_main_last : held_size - 1;
      for (size_t e = 0; e < held_main_count; e++) {
        const held_error_t *error = &held_main[e];
        if (error->n < 0 || error->n >= held_size) continue;
        if (!(held_seen[error->n] >> error->pol & 1u) ||
            held_mask[error->pol][error->n] != (uint8_t)error->errors) {
          differ++;
          if (reported++ < report_limit)
            printf("held: payload symbol %lld pol %d: bits 0x%02x in the run, 0x%02x in its unchanged replay\n",
                   (long long)error->n, error->pol, error->errors, held_mask[error->pol][error->n]);
        }
        held_mask[error->pol][error->n] = 0;
      }
      for (int pol = 0; pol < 2; pol++)
        for (int64_t n = held_main_first < 0 ? 0 : held_main_first; n <= last; n++)
          if (held_mask[pol][n] != 0) {
            differ++;
            if (reported++ < report_limit)
              printf("held: payload symbol %lld pol %d: bits 0x%02x in the unchanged replay only\n", (long long)n,
                     pol, held_mask[pol][n]);
          }
      printf("held: the run replayed unchanged over payload symbols %lld to %lld, %zu symbols with bit errors in "
             "the run, %lld symbols that differ\n",
             (long long)held_main_first, (long long)last, held_main_count, differ);
      failures += differ;
      continue;
    }
    printf("held: FRAME_FORMAT 0x%05x FRAME_CPR 0x%04x CDC_BETA %d held from %d frames before its call, %lld bit "
           "errors in %lld bits\n",
           held->format, held->cpr, (int32_t)held->beta, held_lead,
           (long long)(fd_fec_check_count(FD_FEC_BIT_ERRORS_X) + fd_fec_check_count(FD_FEC_BIT_ERRORS_Y)),
           (long long)(fd_fec_check_count(FD_FEC_BITS_X) + fd_fec_check_count(FD_FEC_BITS_Y)));
    for (int64_t n = start[k]; n < end[k]; n++)
      for (int pol = 0; pol < 2; pol++)
        if (held_seen[n] >> pol & 1u) reference_errors += __builtin_popcount(held_mask[pol][n]);
    for (size_t e = 0; e < held_main_count; e++) {
      const held_error_t *error = &held_main[e];
      unsigned extra;
      if (error->n < start[k] || error->n >= end[k]) continue;
      run_errors += __builtin_popcount(error->errors);
      if (!(held_seen[error->n] >> error->pol & 1u)) {
        unchecked++;
        if (reported++ < report_limit)
          printf("held: payload symbol %lld pol %d: the reference did not check it\n", (long long)error->n,
                 error->pol);
        continue;
      }
      extra = error->errors & ~(unsigned)held_mask[error->pol][error->n];
      if (extra != 0) {
        if (first_differing < 0) first_differing = error->n;
        hits += __builtin_popcount(extra);
        if (reported++ < report_limit)
          printf("held: run only at payload symbol %lld pol %d, bits 0x%02x, %lld symbols after the landing\n",
                 (long long)error->n, error->pol, extra, (long long)(error->n - (start[k] - guard)));
      }
    }
    printf("held: landing %d (frame %lld), payload symbols %lld to %lld: run %lld bit errors, reference %lld, "
           "run only %lld, unchecked %lld, first differing symbol %lld\n",
           k, (long long)held->frame, (long long)start[k], (long long)end[k], run_errors, reference_errors, hits,
           unchecked, (long long)first_differing);
  }
  for (int pol = 0; pol < 2; pol++) free(held_mask[pol]);
  free(held_seen);
  return failures;
}
