#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <math.h>

/* The correlator and frame flywheel of mcd_car on decision indices alone. Each run starts at the rising
   symbol of the carrier lock, at a random place in the frame, with the channel at rotation 0 and decisions
   wrong with probability ps (uniformly to the other points). It prints the share of runs whose LOCK comes
   with a period off the frame or with the channel turned, the frames from the rising symbol to LOCK, and
   after LOCK the frame lock losses, turns and slips per frame and the share of symbols delivered turned.

   "sync_rates tail ps T" instead gives the exact probability that LOCK has not risen n words after the
   rising symbol, with every word found independently and no find off the word. */

#define MISSES 4
#define DIST_MAX 65535
#define TAIL_WORDS 1000
#define TAIL_LIMIT 1e-4

static uint64_t state = 0x9E3779B97F4A7C15ULL;

static uint64_t next(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

static double uniform(void) { return (next() >> 11) * (1.0 / 9007199254740992.0); }

/* states per word: search without a previous find, search g words after one, and a tentative frame lock of
   period p words with m misses whose expected word is k words ahead */
static double search_none, search_prev[TAIL_WORDS + 2], tentative[TAIL_WORDS + 2][MISSES][TAIL_WORDS + 2];
static double next_prev[TAIL_WORDS + 2], next_tentative[TAIL_WORDS + 2][MISSES][TAIL_WORDS + 2];

static int lock_tail(double ps, int thresh) {
  double found = 0.0, term = 1.0;
  for (int k = 0; k <= 32; k++) {
    if (k) term *= (double)(33 - k) / k;
    if (k <= 32 - thresh) found += term * pow(ps, k) * pow(1.0 - ps, 32 - k);
  }
  printf("ps %g T %d: word found with probability %.4f\n", ps, thresh, found);

  search_none = 1.0;
  for (int n = 1; n <= TAIL_WORDS; n++) {
    double next_none = 0.0;
    memset(next_prev, 0, sizeof(next_prev));
    memset(next_tentative, 0, sizeof(next_tentative));
    next_none += search_none * (1.0 - found);
    next_prev[1] += search_none * found;
    for (int g = 1; g < n; g++) {
      next_prev[g + 1] += search_prev[g] * (1.0 - found);
      next_tentative[g][0][g] += search_prev[g] * found;
    }
    for (int p = 1; p < n; p++)
      for (int m = 0; m < MISSES; m++)
        for (int k = 1; k <= p; k++) {
          double mass = tentative[p][m][k];
          if (k > 1) {
            next_tentative[p][m][k - 1] += mass;
          } else if (m + 1 == MISSES) {
            next_none += mass * (1.0 - found);
          } else {
            next_tentative[p][m + 1][p] += mass * (1.0 - found);
          }
        }
    search_none = next_none;
    memcpy(search_prev, next_prev, sizeof(search_prev));
    memcpy(tentative, next_tentative, sizeof(tentative));

    double tail = search_none;
    for (int g = 1; g <= n; g++) tail += search_prev[g];
    for (int p = 1; p <= n; p++)
      for (int m = 0; m < MISSES; m++)
        for (int k = 1; k <= p; k++) tail += tentative[p][m][k];
    if (n <= 16 || tail < TAIL_LIMIT) printf("LOCK later than %d words after the rising symbol: %.3g\n", n, tail);
    if (tail < TAIL_LIMIT) return 0;
  }
  printf("above %g after %d words\n", TAIL_LIMIT, TAIL_WORDS);
  return 0;
}

int main(int argc, char **argv) {
  if (argc == 4 && !strcmp(argv[1], "tail")) return lock_tail(atof(argv[2]), atoi(argv[3]));
  if (argc < 7) {
    fprintf(stderr, "usage: %s mod(0 BPSK, 1 QPSK, 2 8PSK) T frame ps runs frames [word] [seed]\n", argv[0]);
    return 2;
  }
  int mod = atoi(argv[1]), thresh = atoi(argv[2]), frame_len = atoi(argv[3]);
  double ps = atof(argv[4]);
  long runs = atol(argv[5]), frames = atol(argv[6]);
  uint32_t word = argc > 7 ? (uint32_t)strtoul(argv[7], NULL, 16) : 0x1ACFFC1Du;
  if (argc > 8) state ^= (uint64_t)atol(argv[8]) * 0xD1B54A32D192ED03ULL;
  int order = 2 << mod;

  long wrong_period = 0, false_turn = 0, no_lock = 0, lost = 0, slips = 0, locked_frames = 0;
  long turned_symbols = 0, locked_symbols = 0;
  long lock_hist[64] = {0};
  for (long run = 0; run < runs; run++) {
    int hist[32] = {0}, fill = 31, frame = 0, prev = 0, prev_rot = 0, misses = 0, trusted = 0, rot = 0;
    long period = 0, dist = 0, lock_at = -1;
    long offset = (long)(uniform() * frame_len), length = frames * frame_len;
    for (long j = -64; j < length; j++) {
      long pos = (j + offset) % frame_len;
      int sent = (int)(next() % (uint64_t)order);
      if (pos >= frame_len - 32) sent = ((word >> (frame_len - 1 - pos)) & 1) ? order / 2 : 0;
      int dec = (sent + rot) % order;
      if (uniform() < ps) dec = (dec + 1 + (int)(next() % (uint64_t)(order - 1))) % order;
      for (int e = 31; e > 0; e--) hist[e] = hist[e - 1];
      hist[0] = dec;

      /* largest count of a full window, the lower rotation on a tie */
      int full = fill == 31, best = 0, best_count = -1;
      for (int r = 0; full && r < order; r++) {
        int count = 0;
        for (int e = 0; e < 32; e++) count += hist[e] == (r + (int)((word >> e) & 1) * order / 2) % order;
        if (count > best_count) {
          best_count = count;
          best = r;
        }
      }
      int reach = full && best_count >= thresh;
      if (j < 0) {
        fill = reach ? 0 : fill < 31 ? fill + 1 : 31;
        continue;
      }

      int expected = frame && dist == period;
      int find = reach && (!frame || expected);
      int hit = find && expected;
      int establish = find && !frame && prev && prev_rot == best;
      int turn = find && best != 0 && (frame || (establish && trusted && dist == period));
      if (turn && trusted) slips++;
      if (turn) rot = (rot - best + order) % order;
      if (hit && !trusted) {
        lock_at = j + 1;
        if (pos != frame_len - 1 || period % frame_len) wrong_period++;
        if (rot) false_turn++;
      }
      trusted |= hit;
      if (trusted && j >= lock_at) {
        locked_symbols++;
        turned_symbols += rot != 0;
      }
      fill = find ? 0 : fill < 31 ? fill + 1 : 31;
      if (establish) {
        frame = 1;
        period = dist;
        dist = 1;
        misses = 0;
        prev = 0;
      } else if (frame) {
        misses = !expected ? misses : find ? 0 : misses + 1;
        if (misses == MISSES) {
          frame = 0;
          prev = 0;
          lost++;
        }
        dist = expected ? 1 : dist + 1;
      } else {
        prev = find || (prev && dist != DIST_MAX);
        if (find) prev_rot = best;
        dist = find ? 1 : (dist + 1) & DIST_MAX;
      }
    }
    if (lock_at < 0) {
      no_lock++;
      continue;
    }
    long k = (lock_at + frame_len - 1) / frame_len;
    lock_hist[k < 63 ? k : 63]++;
    locked_frames += (length - lock_at) / frame_len;
  }

  printf("mod %d T %d frame %d ps %g word %08X: %ld runs of %ld frames\n", mod, thresh, frame_len, ps, word, runs,
         frames);
  printf("at LOCK: period off the frame %.4g, turned %.4g, none %.4g\n", (double)wrong_period / runs,
         (double)false_turn / runs, (double)no_lock / runs);
  long seen = 0;
  for (int k = 0; k < 64 && seen < runs - no_lock; k++) {
    seen += lock_hist[k];
    if (lock_hist[k]) printf("LOCK within %d frames of the rising symbol: %.6f\n", k, (double)seen / runs);
  }
  if (locked_frames)
    printf("after LOCK per frame: frame lock lost %.4g, turns with a slip %.4g; symbols turned %.4g\n",
           (double)lost / locked_frames, (double)slips / locked_frames,
           (double)turned_symbols / (locked_symbols ? locked_symbols : 1));
  return 0;
}
