/* FEC output checker: symbol accounting and bit errors against the channel's transmitted record */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fd_channel.h"

#define LLR_FIELDS 6
#define LLR_BITS 6
#define HYPOTHESES 32
#define SYNC_SYMBOLS 64
#define SYNC_MAX_ERROR_RATE 0.2

struct checker {
  int lanes;
  int allow_ambiguity;
  int synced;
  int hypothesis;
  int damaged_frame;
  int frame_clean;
  int64_t next_payload;
  int64_t frame;
  int64_t frame_symbols;
  int64_t counts[FD_FEC_COUNTS];
  int64_t hypothesis_errors[HYPOTHESES];
  int reported;
  int pending;
  int pending_count;
  int pending_was_damaged;
  int64_t pending_prefer;
  int pending_llr[2 * SYNC_SYMBOLS * LLR_FIELDS];
};

static struct checker check;
static fd_fec_symbol_hook_t symbol_hook;

void fd_fec_check_set_symbol_hook(fd_fec_symbol_hook_t hook) { symbol_hook = hook; }

void fd_fec_check_init(int lanes) {
  memset(&check, 0, sizeof(check));
  check.lanes = lanes;
  check.frame = -1;
}

void fd_fec_check_set_ambiguity(int allow) { check.allow_ambiguity = allow != 0; }

/* Hard decisions and label rotation */
static int levels_from_label(int format, int label, int *re, int *im) {
  double fr, fi;
  fd_channel_map(format, label, &fr, &fi);
  double scale = format == 1 ? 3.1622776601683795 : format == 2 ? 6.48074069840786 : 1.4142135623730951;
  *re = (int)(fr * scale + (fr > 0 ? 0.5 : -0.5));
  *im = (int)(fi * scale + (fi > 0 ? 0.5 : -0.5));
  return 0;
}

static int label_from_levels(int format, int re, int im) {
  int bits = fd_channel_label_bits(format);
  for (int label = 0; label < (1 << bits); label++) {
    int r, i;
    levels_from_label(format, label, &r, &i);
    if (r == re && i == im) return label;
  }
  return 0;
}

/* Received symbol is the transmitted one turned by quarter turns, so compare with the turned label */
static int rotate_label(int format, int label, int quarter_turns) {
  int re, im;
  levels_from_label(format, label, &re, &im);
  for (int q = 0; q < quarter_turns; q++) {
    int t = re;
    re = -im;
    im = t;
  }
  return label_from_levels(format, re, im);
}

static int popcount(unsigned x) {
  int n = 0;
  for (; x; x &= x - 1) n++;
  return n;
}

static void hypothesis_split(int hypothesis, int *swap, int *rotation) {
  *swap = hypothesis >> 4;
  rotation[0] = (hypothesis >> 2) & 3;
  rotation[1] = hypothesis & 3;
}

/* Bit errors of one received symbol pair against payload symbol n under a hypothesis */
static int symbol_errors(const int *decision, int64_t n, int hypothesis, int *format_out) {
  int swap, rotation[2];
  hypothesis_split(hypothesis, &swap, rotation);
  int errors = 0;
  for (int pol = 0; pol < 2; pol++) {
    int label, format, first;
    int64_t frame;
    if (!fd_channel_tx_payload(pol ^ swap, n, &label, &format, &frame, &first)) return -1;
    if (format_out) *format_out = format;
    int expected = rotate_label(format, label, rotation[pol]);
    int bits = fd_channel_label_bits(format);
    errors += popcount((unsigned)(decision[pol] ^ expected) & ((1u << bits) - 1));
  }
  return errors;
}

/* Word unpacking */
static int llr_field(const uint32_t *llr, int lanes, int pol, int lane, int field) {
  int bit = (pol == 0 ? lanes * LLR_FIELDS * LLR_BITS : 0) + lane * LLR_FIELDS * LLR_BITS +
            field * LLR_BITS;
  unsigned value = 0;
  for (int b = 0; b < LLR_BITS; b++)
    value |= ((llr[(bit + b) / 32] >> ((bit + b) % 32)) & 1u) << b;
  return (value & 0x20u) ? (int)value - 64 : (int)value;
}

/* Find the transmitted frame whose first payload symbols match the word from start_lane on */
static void decide_stride(const int *llr_ints, int stride, int format, int lane, int *decision);

/* Hypothesis h is swap * 16 + quadrant X * 4 + quadrant Y; only 0 is tried unless allowed */
static int64_t find_frame(const int *llr_ints, int stride, int start_lane, int count, int64_t prefer,
                          int *hypothesis_out) {
  int64_t best_frame = -1;
  int best_hypothesis = 0;
  double best_rate = 2.0;
  int64_t last = fd_channel_tx_frames();
  int allowed = check.allow_ambiguity ? HYPOTHESES : 1;
  int64_t any_frame = -1;
  int any_hypothesis = 0;
  double any_rate = 2.0;
  int decisions[2 * SYNC_SYMBOLS];
  for (int64_t f = last; f >= 0 && f > last - 4096; f--) {
    int64_t first = fd_channel_frame_first_payload(f);
    int format = 0;
    if (first < 0 || !fd_channel_tx_payload(0, first, NULL, &format, NULL, NULL)) continue;
    int usable = 0;
    for (int l = start_lane; l < count && usable < SYNC_SYMBOLS; l++, usable++)
      decide_stride(llr_ints, stride, format, l, &decisions[2 * usable]);
    for (int h = 0; h < HYPOTHESES; h++) {
      int errors = 0, bits = 0, ok = 1;
      for (int s = 0; s < usable; s++) {
        int symbol_format = 0;
        int e = symbol_errors(&decisions[2 * s], first + s, h, &symbol_format);
        if (e < 0) {
          ok = 0;
          break;
        }
        errors += e;
        bits += 2 * fd_channel_label_bits(symbol_format);
      }
      if (!ok || bits == 0) continue;
      double rate = (double)errors / bits;
      if (rate < any_rate) {
        any_rate = rate;
        any_frame = f;
        any_hypothesis = h;
      }
      if (h >= allowed) continue;
      if (rate < best_rate || (rate == best_rate && f == prefer)) {
        best_rate = rate;
        best_frame = f;
        best_hypothesis = h;
      }
    }
  }
  if (best_rate > SYNC_MAX_ERROR_RATE) {
    fprintf(stderr,
            "fec check: no transmitted frame matches the frame start (best error rate %.3f at "
            "frame %lld; over every swap and quadrant %.3f at frame %lld, hypothesis %d)\n",
            best_rate, (long long)best_frame, any_rate, (long long)any_frame, any_hypothesis);
    return -1;
  }
  *hypothesis_out = best_hypothesis;
  return best_frame;
}

static void fail(const char *what, int64_t detail) {
  if (check.reported < 20)
    fprintf(stderr, "fec check: %s (word %lld, detail %lld)\n", what,
            (long long)check.counts[FD_FEC_WORDS], (long long)detail);
  check.reported++;
}

static void close_frame(void) {
  if (check.frame < 0) return;
  if (check.damaged_frame) {
    int64_t first = fd_channel_frame_first_payload(check.frame);
    int format;
    int64_t frame;
    int is_first;
    int label;
    int spacing_known = first >= 0 && fd_channel_tx_payload(0, first, &label, &format, &frame, &is_first);
    if (spacing_known && fd_channel_frame_first_payload(check.frame + 1) >= 0) {
      int64_t expected = fd_channel_frame_first_payload(check.frame + 1) - first;
      if (expected > check.frame_symbols)
        check.counts[FD_FEC_LOST_SYMBOLS] += expected - check.frame_symbols;
    }
  } else if (check.frame_clean) {
    check.counts[FD_FEC_FRAMES_CLEAN]++;
  }
}

/* Hard decision of one lane, X and Y labels, a zero LLR taken as bit 1 */
static void decide_stride(const int *llr_ints, int stride, int format, int lane, int *decision) {
  for (int pol = 0; pol < 2; pol++) {
    int bits = fd_channel_label_bits(format);
    int label = 0;
    for (int j = 0; j < bits; j++) {
      int value = llr_ints[(pol * stride + lane) * LLR_FIELDS + j];
      if (value <= 0) label |= 1 << j;
    }
    decision[pol] = label;
  }
}

static void decide(const int *llr_ints, int format, int lane, int *decision) {
  decide_stride(llr_ints, check.lanes, format, lane, decision);
}

static void check_unused_fields(const int *llr_ints, int format, int lane) {
  int used = fd_channel_label_bits(format);
  for (int pol = 0; pol < 2; pol++)
    for (int j = used; j < LLR_FIELDS; j++)
      if (llr_ints[(pol * check.lanes + lane) * LLR_FIELDS + j] != 0) {
        check.counts[FD_FEC_FORMAT_ERRORS]++;
        fail("unused LLR field not zero", lane);
        return;
      }
}

static void check_symbol(const int *llr_ints, int lane) {
  int64_t n = check.next_payload;
  int label, format, first;
  int64_t frame;
  if (!fd_channel_tx_payload(0, n, &label, &format, &frame, &first)) {
    check.counts[FD_FEC_ACCOUNTING_ERRORS]++;
    fail("payload symbol beyond the transmitted record", n);
    check.synced = 0;
    return;
  }
  if (frame != check.frame && !check.damaged_frame) {
    check.counts[FD_FEC_ACCOUNTING_ERRORS]++;
    fail("frame ran past its payload without a frame start", frame);
    check.synced = 0;
    return;
  }
  check_unused_fields(llr_ints, format, lane);
  check.next_payload++;
  check.frame_symbols++;
  if (check.damaged_frame) return;
  check.counts[FD_FEC_SYMBOLS_CHECKED]++;

  int decision[2];
  decide(llr_ints, format, lane, decision);
  for (int pol = 0; pol < 2; pol++)
    for (int j = 0; j < fd_channel_label_bits(format); j++)
      if (llr_ints[(pol * check.lanes + lane) * LLR_FIELDS + j] == 0) check.counts[FD_FEC_ZERO_LLRS]++;
  for (int h = 0; h < HYPOTHESES; h++) {
    int e = symbol_errors(decision, n, h, NULL);
    if (e > 0) check.hypothesis_errors[h] += e;
  }
  int swap, rotation[2];
  hypothesis_split(check.hypothesis, &swap, rotation);
  for (int pol = 0; pol < 2; pol++) {
    int tx_label;
    fd_channel_tx_payload(pol ^ swap, n, &tx_label, NULL, NULL, NULL);
    int expected = rotate_label(format, tx_label, rotation[pol]);
    int bits = fd_channel_label_bits(format);
    check.counts[pol ? FD_FEC_BITS_Y : FD_FEC_BITS_X] += bits;
    check.counts[pol ? FD_FEC_BIT_ERRORS_Y : FD_FEC_BIT_ERRORS_X] +=
        popcount((unsigned)(decision[pol] ^ expected) & ((1u << bits) - 1));
    if (symbol_hook) symbol_hook(n, pol, (unsigned)(decision[pol] ^ expected) & ((1u << bits) - 1));
  }
}

static void start_of_frame(int damaged) {
  int64_t expected_frame = check.frame >= 0 ? check.frame + 1 : -1;
  int was_damaged = check.damaged_frame;
  int64_t first = fd_channel_frame_first_payload(expected_frame);

  close_frame();
  check.counts[FD_FEC_FRAME_STARTS]++;

  if (check.synced && !was_damaged) {
    /* a clean frame must be followed exactly by the next one */
    if (first != check.next_payload) {
      check.counts[FD_FEC_ACCOUNTING_ERRORS]++;
      fail("frame start not at a transmitted frame start", check.next_payload);
      check.synced = 0;
    }
  }
  if (!check.synced || was_damaged) {
    /* The search waits for SYNC_SYMBOLS symbols, because a few symbols match some frame by chance */
    check.pending = 1;
    check.pending_count = 0;
    check.pending_was_damaged = was_damaged && check.synced;
    check.pending_prefer = expected_frame;
    check.synced = 0;
    check.frame = -1;
    check.damaged_frame = damaged && !was_damaged;
    if (check.damaged_frame) check.counts[FD_FEC_FRAMES_DAMAGED]++;
    return;
  }
  check.frame = expected_frame;
  check.frame_symbols = 0;
  check.frame_clean = 1;
  check.damaged_frame = damaged && !was_damaged;
  if (check.damaged_frame) check.counts[FD_FEC_FRAMES_DAMAGED]++;
}

/* Collects symbols after an unsynchronized frame start and searches once enough are held */
static void pending_symbol(const int *llr_ints, int lane) {
  for (int pol = 0; pol < 2; pol++)
    for (int j = 0; j < LLR_FIELDS; j++)
      check.pending_llr[(pol * SYNC_SYMBOLS + check.pending_count) * LLR_FIELDS + j] =
          llr_ints[(pol * check.lanes + lane) * LLR_FIELDS + j];
  check.pending_count++;
  if (check.pending_count < SYNC_SYMBOLS) return;
  check.pending = 0;
  int hypothesis = 0;
  int64_t found = find_frame(check.pending_llr, SYNC_SYMBOLS, 0, SYNC_SYMBOLS,
                             check.pending_prefer, &hypothesis);
  if (found < 0) return;
  if (check.pending_was_damaged && found != check.pending_prefer) {
    check.counts[FD_FEC_ACCOUNTING_ERRORS]++;
    fail("frame after a damaged frame is not the next transmitted frame", found);
  }
  if (!check.pending_was_damaged) check.counts[FD_FEC_SYNCS]++;
  check.synced = 1;
  check.hypothesis = hypothesis;
  check.frame = found;
  check.next_payload = fd_channel_frame_first_payload(found) + SYNC_SYMBOLS;
  check.frame_symbols = SYNC_SYMBOLS;
  check.frame_clean = 1;
}

int fd_fec_check_word_ints(int valid, const int *llr_ints, const int *mask_ints, int frame_start,
                           int start_lane, int damaged) {
  if (!valid) return 0;
  check.counts[FD_FEC_WORDS]++;
  int count = 0;
  while (count < check.lanes && mask_ints[count]) count++;
  for (int l = count; l < check.lanes; l++)
    if (mask_ints[l]) {
      check.counts[FD_FEC_FORMAT_ERRORS]++;
      fail("lane mask not packed to the low lanes", l);
      break;
    }
  check.counts[FD_FEC_SYMBOLS] += count;
  if (damaged) check.counts[FD_FEC_DAMAGED_WORDS]++;

  if (frame_start && (start_lane < 0 || start_lane >= count)) {
    check.counts[FD_FEC_ACCOUNTING_ERRORS]++;
    fail("frame start lane outside the word", start_lane);
    frame_start = 0;
  }

  int end_old = frame_start ? start_lane : count;
  if (damaged && check.synced && !frame_start && !check.damaged_frame) {
    check.damaged_frame = 1;
    check.counts[FD_FEC_FRAMES_DAMAGED]++;
  }
  if (check.synced) {
    for (int l = 0; l < end_old && check.synced; l++) check_symbol(llr_ints, l);
  } else if (check.pending) {
    for (int l = 0; l < end_old; l++) {
      if (check.synced)
        check_symbol(llr_ints, l);
      else if (check.pending)
        pending_symbol(llr_ints, l);
    }
  }

  if (frame_start) {
    start_of_frame(damaged);
    for (int l = start_lane; l < count; l++) {
      if (check.synced)
        check_symbol(llr_ints, l);
      else if (check.pending)
        pending_symbol(llr_ints, l);
    }
  }

  /* A partial word is the flush at loss of lock */
  if (count < check.lanes) {
    check.counts[FD_FEC_FLUSHES]++;
    check.synced = 0;
    check.pending = 0;
    check.frame = -1;
    check.damaged_frame = 0;
  }
  return fd_fec_check_errors();
}

int fd_fec_check_word(int valid, const uint32_t *llr, const uint32_t *lane_mask, int frame_start,
                      int start_lane, int damaged) {
  if (!valid) return 0;
  int lanes = check.lanes;
  int *llr_ints = (int *)malloc(sizeof(int) * 2 * (size_t)lanes * LLR_FIELDS);
  int *mask_ints = (int *)malloc(sizeof(int) * (size_t)lanes);
  for (int pol = 0; pol < 2; pol++)
    for (int l = 0; l < lanes; l++)
      for (int j = 0; j < LLR_FIELDS; j++)
        llr_ints[(pol * lanes + l) * LLR_FIELDS + j] = llr_field(llr, lanes, pol, l, j);
  for (int l = 0; l < lanes; l++) mask_ints[l] = (lane_mask[l / 32] >> (l % 32)) & 1u;
  int result = fd_fec_check_word_ints(valid, llr_ints, mask_ints, frame_start, start_lane, damaged);
  free(llr_ints);
  free(mask_ints);
  return result;
}

/* Results */
int64_t fd_fec_check_count(int which) {
  if (which < 0 || which >= FD_FEC_COUNTS) return 0;
  return check.counts[which];
}

double fd_fec_check_ber(int pol) {
  int64_t bits = check.counts[pol ? FD_FEC_BITS_Y : FD_FEC_BITS_X];
  int64_t errors = check.counts[pol ? FD_FEC_BIT_ERRORS_Y : FD_FEC_BIT_ERRORS_X];
  return bits ? (double)errors / (double)bits : 1.0;
}

int fd_fec_check_errors(void) {
  return (int)(check.counts[FD_FEC_ACCOUNTING_ERRORS] + check.counts[FD_FEC_FORMAT_ERRORS]);
}

int fd_fec_check_best_hypothesis(void) {
  int best = 0;
  for (int h = 1; h < HYPOTHESES; h++)
    if (check.hypothesis_errors[h] < check.hypothesis_errors[best]) best = h;
  return best;
}

void fd_fec_check_report(void) {
  static const char *names[FD_FEC_COUNTS] = {
      "words",          "symbols",        "symbols checked", "frame starts",  "clean frames",
      "damaged frames", "damaged words",  "flushes",         "syncs",         "accounting errors",
      "format errors",  "bits X",         "bits Y",          "bit errors X",  "bit errors Y",
      "zero LLRs",      "lost symbols"};
  for (int c = 0; c < FD_FEC_COUNTS; c++)
    printf("fec check: %-18s %lld\n", names[c], (long long)check.counts[c]);
  printf("fec check: BER X %.3e, BER Y %.3e, hypothesis in use %d, best %d\n", fd_fec_check_ber(0),
         fd_fec_check_ber(1), check.hypothesis, fd_fec_check_best_hypothesis());
}

/* Plain decisions of the carrier recovery output against the points sent, for the bit error
 * ratio of blind mode without the differential code. Each block and polarization counts in the
 * quadrant that fits it best, so a slip between headers does not count. */
static struct {
  int synced;
  int64_t frame;
  int64_t counts[4];
} plain;

void fd_plain_check_init(void) { memset(&plain, 0, sizeof(plain)); }

static int plain_label(int format, int re, int im) {
  int unit = format == 2 ? 112 : format == 1 ? 229 : 512;
  int levels = format == 2 ? 8 : format == 1 ? 4 : 2;
  int value[2] = {re, im};
  int odd[2];
  for (int d = 0; d < 2; d++) {
    int k = value[d] >= 0 ? value[d] / (2 * unit) : -((-value[d] - 1) / (2 * unit)) - 1;
    if (k < -levels / 2) k = -levels / 2;
    if (k > levels / 2 - 1) k = levels / 2 - 1;
    odd[d] = 2 * k + 1;
  }
  return label_from_levels(format, odd[0], odd[1]);
}

static void plain_failure(const char *what, int64_t value) {
  plain.counts[FD_PLAIN_FAILURES]++;
  if (plain.counts[FD_PLAIN_FAILURES] <= 10) printf("plain check: %s (%lld)\n", what, (long long)value);
}

/*
 * The carrier recovery output reaches index 0 of a frame while the transmitter is early in the
 * same frame, because the slice holds far less than half a frame, which names the frame.
 */
void fd_plain_check_block(int lock, int index0, int spacing, const int *x_re, const int *x_im,
                          const int *y_re, const int *y_im) {
  int64_t errors[2][4] = {{0, 0, 0, 0}, {0, 0, 0, 0}};
  if (!lock) {
    plain.synced = 0;
    return;
  }
  for (int l = 0; l < check.lanes; l++) {
    int index = (index0 + l) % 16384;
    int64_t first;
    int64_t n;
    if (index == 0) {
      if (plain.synced) {
        plain.frame++;
      } else if (fd_channel_tx_index() < 8192) {
        plain.frame = fd_channel_tx_frames();
        plain.synced = 1;
      } else {
        plain_failure("frame start with the transmitter late in its frame", fd_channel_tx_index());
      }
    }
    if (!plain.synced || index < 65 || (index - 64) % spacing == 0) continue;
    first = fd_channel_frame_first_payload(plain.frame);
    n = first + (index - 64) - (index - 64 + spacing - 1) / spacing;
    for (int pol = 0; pol < 2; pol++) {
      int format;
      int line;
      int64_t frame;
      int decision;
      if (first < 0 || !fd_channel_tx_payload(pol, n, NULL, &format, &frame, NULL) ||
          !fd_channel_tx_payload_line(pol, n, &line) || frame != plain.frame) {
        plain_failure("payload symbol not in the transmitted record", n);
        plain.synced = 0;
        return;
      }
      decision = pol == 0 ? plain_label(format, x_re[l], x_im[l]) : plain_label(format, y_re[l], y_im[l]);
      for (int t = 0; t < 4; t++)
        errors[pol][t] += popcount((unsigned)(decision ^ rotate_label(format, line, t)));
      plain.counts[FD_PLAIN_BITS] += fd_channel_label_bits(format);
    }
    plain.counts[FD_PLAIN_SYMBOLS]++;
  }
  for (int pol = 0; pol < 2; pol++) {
    int64_t least = errors[pol][0];
    for (int t = 1; t < 4; t++)
      if (errors[pol][t] < least) least = errors[pol][t];
    plain.counts[FD_PLAIN_ERRORS] += least;
  }
}

int64_t fd_plain_check_count(int which) {
  if (which < 0 || which > 3) return 0;
  return plain.counts[which];
}
