#include <stdlib.h>
#include <string.h>

#include "apz_model_internal.h"

#define COMB_HANDLES 4
#define COMB_NUMBERS 0x10000
#define COMB_SKEW_BEATS 64
#define COMB_FORCE_BEATS 32
#define COMB_ABSENT_RUN 32
#define COMB_MAX_LATENCY 4
#define COMB_MAX_DELAY 511

struct comb_beat {
  int valid;
  int number;
  uint64_t data;
  uint16_t erased;
};

struct comb_aperture {
  /* settings written, and those latched at the last restart */
  int next_enabled;
  int next_delay;
  int enabled;
  int delay_beats;
  int delay_lanes;

  /* last delayed number presented, skew buffer and held previous beat */
  int last_defined;
  int last;
  struct comb_beat buffer[COMB_SKEW_BEATS];
  struct comb_beat held;
  int run;

  /* beat of the cycle being gathered */
  int pending;
  uint64_t pending_data;
  uint32_t pending_user;

  /* cycles of the last late beats, which a reset may still drop */
  int late_cycle[COMB_MAX_LATENCY];
  int late_next;

  long long late;
  long long absent;
  long long absent_runs;
};

struct comb_output {
  int leave_cycle;
  int cycle;
  int number;
  uint64_t data[APZ_COMB_APERTURES];
  uint16_t erased[APZ_COMB_APERTURES];
  uint8_t absent;
  uint8_t run_event;
};

struct comb_context {
  int n_aperture;
  int latency;
  struct comb_aperture ap[APZ_COMB_APERTURES];

  /* next combined beat number */
  int t_defined;
  int t;

  /* first cycle not yet handled, and whether it holds gathered beats */
  int now;
  int gathered;
  int restart_cycle;

  struct comb_output *out;
  int outputs;
  int capacity;

  long long cases[APZ_COMB_CASES];
};

static struct comb_context *combiners[COMB_HANDLES];

static struct comb_context *comb_of(int h, const char *func) {
  if (h < 0 || h >= COMB_HANDLES || !combiners[h]) {
    apz_fail(func, "combiner %d is not live", h);
  }
  return combiners[h];
}

static int diff(int x, int y) {
  return (int16_t)(uint16_t)(x - y);
}

static int after(int x, int y) {
  return diff(x, y) > 0;
}

static int next_number(int x) {
  return (x + 1) & (COMB_NUMBERS - 1);
}

/* restart */

static void restart_state(struct comb_context *k) {
  int a;
  k->t_defined = 0;
  k->t = 0;
  for (a = 0; a < k->n_aperture; a++) {
    struct comb_aperture *p = &k->ap[a];
    p->enabled = p->next_enabled;
    p->delay_beats = p->next_delay >> 4;
    p->delay_lanes = p->next_delay & 15;
    p->last_defined = 0;
    p->last = 0;
    memset(p->buffer, 0, sizeof(p->buffer));
    memset(&p->held, 0, sizeof(p->held));
    p->run = 0;
  }
}

static void forget_late(struct comb_aperture *p) {
  int i;
  for (i = 0; i < COMB_MAX_LATENCY; i++) {
    p->late_cycle[i] = -1;
  }
  p->late_next = 0;
}

int apz_m_comb_new(int n_aperture, int latency) {
  struct comb_context *k;
  int h;
  int a;
  apz_check_range("apz_m_comb_new", "n_aperture", n_aperture, 1, APZ_COMB_APERTURES);
  apz_check_range("apz_m_comb_new", "latency", latency, 0, COMB_MAX_LATENCY);
  for (h = 0; h < COMB_HANDLES; h++) {
    if (!combiners[h]) {
      break;
    }
  }
  if (h == COMB_HANDLES) {
    apz_fail("apz_m_comb_new", "more than %d live combiners", COMB_HANDLES);
  }
  k = (struct comb_context *)calloc(1, sizeof(*k));
  if (!k) {
    apz_fail("apz_m_comb_new", "out of memory");
  }
  k->n_aperture = n_aperture;
  k->latency = latency;
  k->ap[0].next_enabled = 1;
  k->restart_cycle = -1;
  for (a = 0; a < APZ_COMB_APERTURES; a++) {
    forget_late(&k->ap[a]);
  }
  restart_state(k);
  combiners[h] = k;
  return h;
}

void apz_m_comb_free(int h) {
  struct comb_context *k = comb_of(h, "apz_m_comb_free");
  free(k->out);
  free(k);
  combiners[h] = NULL;
}

void apz_m_comb_config(int h, int aperture, int enable, int delay) {
  struct comb_context *k = comb_of(h, "apz_m_comb_config");
  apz_check_range("apz_m_comb_config", "aperture", aperture, 0, k->n_aperture - 1);
  apz_check_range("apz_m_comb_config", "delay", delay, 0, COMB_MAX_DELAY);
  k->ap[aperture].next_enabled = enable != 0;
  k->ap[aperture].next_delay = delay;
}

/* combined beats */

static int stored(const struct comb_aperture *p, int number) {
  const struct comb_beat *entry = &p->buffer[number % COMB_SKEW_BEATS];
  return entry->valid && entry->number == number;
}

/*
 * True when beat t can leave. The 32-beat rule looks at the undelayed number, so
 * that the delay does not use up the skew budget; force is set when only that
 * rule lets the beat leave, and limit when the beat is complete at the limit.
 */
static int may_leave(const struct comb_context *k, int t, int *force, int *silent, int *limit) {
  int complete = 1;
  int forced = 0;
  int a;
  *silent = 0;
  for (a = 0; a < k->n_aperture; a++) {
    const struct comb_aperture *p = &k->ap[a];
    if (!p->enabled) {
      continue;
    }
    if (!stored(p, t) && !(p->last_defined && after(p->last, t))) {
      complete = 0;
    }
    if (p->last_defined && diff(p->last - p->delay_beats, t) >= COMB_FORCE_BEATS) {
      forced = 1;
    }
    if (!p->last_defined) {
      *silent = 1;
    }
  }
  *force = forced && !complete;
  *limit = forced && complete;
  return complete || forced;
}

static struct comb_output *new_output(struct comb_context *k) {
  if (k->outputs == k->capacity) {
    int capacity = k->capacity ? 2 * k->capacity : 4096;
    struct comb_output *grown =
        (struct comb_output *)realloc(k->out, sizeof(struct comb_output) * (size_t)capacity);
    if (!grown) {
      apz_fail("apz_m_comb_run", "out of memory");
    }
    k->out = grown;
    k->capacity = capacity;
  }
  memset(&k->out[k->outputs], 0, sizeof(struct comb_output));
  return &k->out[k->outputs++];
}

static void shift_lanes(const struct comb_beat *previous, const struct comb_beat *current,
                        int shift, uint64_t *data, uint16_t *erased) {
  int lane;
  *data = 0;
  *erased = 0;
  for (lane = 0; lane < APZ_LANES; lane++) {
    const struct comb_beat *source = lane >= shift ? current : previous;
    int from = lane >= shift ? lane - shift : APZ_LANES + lane - shift;
    if (source->valid) {
      *data |= ((source->data >> (4 * from)) & 0xF) << (4 * lane);
      *erased |= (uint16_t)(((source->erased >> from) & 1) << lane);
    } else {
      *erased |= (uint16_t)(1u << lane);
    }
  }
}

static void leave(struct comb_context *k, int cycle, int force, int silent) {
  struct comb_output *o = new_output(k);
  int absent_any = 0;
  int a;

  o->leave_cycle = cycle;
  o->cycle = cycle + k->latency;
  o->number = k->t;
  for (a = 0; a < k->n_aperture; a++) {
    struct comb_aperture *p = &k->ap[a];
    struct comb_beat current;
    if (!p->enabled) {
      o->erased[a] = 0xFFFF;
      p->run = 0;
      continue;
    }

    /* beat t of the aperture and its held predecessor */
    memset(&current, 0, sizeof(current));
    if (stored(p, k->t)) {
      current = p->buffer[k->t % COMB_SKEW_BEATS];
      p->buffer[k->t % COMB_SKEW_BEATS].valid = 0;
    }
    shift_lanes(&p->held, &current, p->delay_lanes, &o->data[a], &o->erased[a]);
    if (p->delay_lanes && current.valid) {
      k->cases[p->held.valid ? APZ_COMB_SHIFT : APZ_COMB_SHIFT_MISSING]++;
    }
    p->held = current;

    /* absent beats and runs */
    if (!current.valid) {
      o->absent |= (uint8_t)(1u << a);
      p->absent++;
      absent_any = 1;
      p->run++;
      if (p->run == COMB_ABSENT_RUN) {
        o->run_event |= (uint8_t)(1u << a);
        p->absent_runs++;
        k->cases[APZ_COMB_RUN]++;
      }
    } else {
      p->run = 0;
    }
  }

  if (force) {
    k->cases[silent ? APZ_COMB_FORCED_SILENT : APZ_COMB_FORCED]++;
  } else {
    k->cases[absent_any ? APZ_COMB_SHOWN_NONE : APZ_COMB_COMPLETE]++;
  }
  if (k->t == COMB_NUMBERS - 1) {
    k->cases[APZ_COMB_WRAP]++;
  }
  k->t = next_number(k->t);
}

/* one leave a cycle; returns whether beat t left */
static int try_leave(struct comb_context *k, int cycle) {
  int force;
  int silent;
  int limit;
  if (!k->t_defined || !may_leave(k, k->t, &force, &silent, &limit)) {
    return 0;
  }
  if (limit) {
    k->cases[APZ_COMB_LIMIT_COMPLETE]++;
  }
  leave(k, cycle, force, silent);
  if (may_leave(k, k->t, &force, &silent, &limit)) {
    k->cases[APZ_COMB_BACKLOG]++;
  }
  return 1;
}

/* input beats */

static int delayed(const struct comb_aperture *p) {
  return (int)((p->pending_user >> 16) + (uint32_t)p->delay_beats) & (COMB_NUMBERS - 1);
}

static void define_t(struct comb_context *k) {
  int first = -1;
  int presenting = 0;
  int a;
  int b;
  for (a = 0; a < k->n_aperture; a++) {
    int earliest = 1;
    if (!k->ap[a].pending || !k->ap[a].enabled) {
      continue;
    }
    presenting++;
    for (b = 0; b < k->n_aperture; b++) {
      if (k->ap[b].pending && k->ap[b].enabled && after(delayed(&k->ap[a]), delayed(&k->ap[b]))) {
        earliest = 0;
      }
    }
    if (earliest && first < 0) {
      first = a;
    }
  }
  if (!presenting) {
    return;
  }
  if (first < 0) {
    apz_fail("apz_m_comb_beat", "first beats of cycle %d have no earliest delayed number", k->now);
  }
  k->t_defined = 1;
  k->t = delayed(&k->ap[first]);
  if (presenting > 1) {
    k->cases[APZ_COMB_JOINT_START]++;
  }
}

static void count_late(struct comb_context *k, struct comb_aperture *p, int which) {
  p->late++;
  p->late_cycle[p->late_next] = k->now;
  p->late_next = (p->late_next + 1) % COMB_MAX_LATENCY;
  k->cases[which]++;
}

static void accept(struct comb_context *k, struct comb_aperture *p) {
  int u = delayed(p);
  int distance;

  if (k->now == k->restart_cycle + 1) {
    k->cases[APZ_COMB_FIRST_AFTER]++;
  }
  if (!p->enabled) {
    k->cases[APZ_COMB_IGNORED]++;
    return;
  }
  if (p->last_defined && !after(u, p->last)) {
    count_late(k, p, APZ_COMB_LATE_OLD);
    return;
  }
  if (p->last_defined && u != next_number(p->last)) {
    k->cases[APZ_COMB_JUMP]++;
  }
  p->last_defined = 1;
  p->last = u;

  distance = diff(u, k->t);
  if (distance < 0) {
    count_late(k, p, APZ_COMB_LATE_BEFORE);
  } else if (distance >= COMB_SKEW_BEATS) {
    count_late(k, p, APZ_COMB_LATE_OUTSIDE);
  } else if (stored(p, u)) {
    /* numbers that went round the circle came back to one the buffer holds */
    count_late(k, p, APZ_COMB_LATE_HELD);
  } else {
    struct comb_beat *entry = &p->buffer[u % COMB_SKEW_BEATS];
    if (entry->valid) {
      apz_fail("apz_m_comb_beat", "skew buffer entry of beat %d still holds beat %d", u,
               entry->number);
    }
    entry->valid = 1;
    entry->number = u;
    entry->data = p->pending_data;
    entry->erased = (uint16_t)(p->pending_user & 0xFFFF);
    k->cases[APZ_COMB_STORED]++;
    if (distance == COMB_FORCE_BEATS - 1) {
      k->cases[APZ_COMB_LEAD_LIMIT]++;
    }
    if (distance == COMB_SKEW_BEATS - 1) {
      k->cases[APZ_COMB_WINDOW_EDGE]++;
    }
  }
}

/* handles the cycle now and every idle cycle up to and including the given one */
static void run_to(struct comb_context *k, int cycle) {
  int a;
  if (cycle < k->now) {
    return;
  }
  if (k->gathered) {
    if (!k->t_defined) {
      define_t(k);
    }
    for (a = 0; a < k->n_aperture; a++) {
      if (k->ap[a].pending) {
        accept(k, &k->ap[a]);
        k->ap[a].pending = 0;
      }
    }
    k->gathered = 0;
  }

  /* the state changes only through leaves until the next input */
  while (k->now <= cycle) {
    if (!try_leave(k, k->now)) {
      k->now = cycle + 1;
      break;
    }
    k->now++;
  }
}

void apz_m_comb_run(int h, int cycle) {
  run_to(comb_of(h, "apz_m_comb_run"), cycle);
}

void apz_m_comb_beat(int h, int cycle, int aperture, long long data, int user) {
  struct comb_context *k = comb_of(h, "apz_m_comb_beat");
  struct comb_aperture *p;
  apz_check_range("apz_m_comb_beat", "aperture", aperture, 0, k->n_aperture - 1);
  if (cycle < k->now) {
    apz_fail("apz_m_comb_beat", "beat of cycle %d after cycle %d was handled", cycle, k->now - 1);
  }
  if (cycle > k->now) {
    run_to(k, cycle - 1);
  }
  p = &k->ap[aperture];
  if (p->pending) {
    apz_fail("apz_m_comb_beat", "two beats of aperture %d in cycle %d", aperture, cycle);
  }
  p->pending = 1;
  p->pending_data = (uint64_t)data;
  p->pending_user = (uint32_t)user;
  k->gathered = 1;
}

/* the state restarts at the end of the given cycle, after the beats of that cycle */
void apz_m_comb_restart(int h, int cycle) {
  struct comb_context *k = comb_of(h, "apz_m_comb_restart");
  int index;
  run_to(k, cycle);
  for (index = k->outputs - 1; index >= 0 && k->out[index].cycle > cycle; index--) {
    k->cases[APZ_COMB_ACROSS_RESTART]++;
  }
  for (index = 0; index < k->n_aperture; index++) {
    if (k->ap[index].run > 0 && k->ap[index].run < COMB_ABSENT_RUN) {
      k->cases[APZ_COMB_RUN_CUT]++;
    }
  }
  restart_state(k);
  k->restart_cycle = cycle;
  k->now = cycle + 1;
  k->cases[APZ_COMB_RESTART]++;
}

/*
 * A cycle of datapath reset also drops, with their events, the combined beats
 * that would reach the ingest in that cycle or later, because the ingest takes
 * nothing in reset. The late events of beats taken in the latency - 1 cycles
 * before it go with them.
 */
void apz_m_comb_reset(int h, int cycle) {
  struct comb_context *k = comb_of(h, "apz_m_comb_reset");
  int a;
  int i;
  run_to(k, cycle);
  while (k->outputs > 0 && k->out[k->outputs - 1].cycle >= cycle) {
    struct comb_output *o = &k->out[k->outputs - 1];
    for (a = 0; a < k->n_aperture; a++) {
      k->ap[a].absent -= (o->absent >> a) & 1;
      k->ap[a].absent_runs -= (o->run_event >> a) & 1;
    }
    k->cases[APZ_COMB_DROPPED]++;
    k->outputs--;
  }
  for (a = 0; a < k->n_aperture; a++) {
    struct comb_aperture *p = &k->ap[a];
    for (i = 0; i < COMB_MAX_LATENCY; i++) {
      if (p->late_cycle[i] >= 0 && p->late_cycle[i] > cycle - k->latency) {
        p->late--;
        k->cases[APZ_COMB_LATE_DROPPED]++;
      }
    }
    forget_late(p);
  }
  restart_state(k);
  k->restart_cycle = cycle;
  k->now = cycle + 1;
  k->cases[APZ_COMB_RESET]++;
}

/* results */

static const struct comb_output *output_of(int h, int index, const char *func) {
  struct comb_context *k = comb_of(h, func);
  apz_check_range(func, "index", index, 0, k->outputs - 1);
  return &k->out[index];
}

int apz_m_comb_outputs(int h) {
  return comb_of(h, "apz_m_comb_outputs")->outputs;
}

int apz_m_comb_out_cycle(int h, int index) {
  return output_of(h, index, "apz_m_comb_out_cycle")->cycle;
}

int apz_m_comb_out_number(int h, int index) {
  return output_of(h, index, "apz_m_comb_out_number")->number;
}

long long apz_m_comb_out_data(int h, int index, int aperture) {
  const struct comb_output *o = output_of(h, index, "apz_m_comb_out_data");
  apz_check_range("apz_m_comb_out_data", "aperture", aperture, 0, APZ_COMB_APERTURES - 1);
  return (long long)o->data[aperture];
}

int apz_m_comb_out_erased(int h, int index, int aperture) {
  const struct comb_output *o = output_of(h, index, "apz_m_comb_out_erased");
  apz_check_range("apz_m_comb_out_erased", "aperture", aperture, 0, APZ_COMB_APERTURES - 1);
  return o->erased[aperture];
}

int apz_m_comb_out_absent(int h, int index) {
  return output_of(h, index, "apz_m_comb_out_absent")->absent;
}

int apz_m_comb_out_run(int h, int index) {
  return output_of(h, index, "apz_m_comb_out_run")->run_event;
}

static const struct comb_aperture *aperture_of(int h, int aperture, const char *func) {
  struct comb_context *k = comb_of(h, func);
  apz_check_range(func, "aperture", aperture, 0, k->n_aperture - 1);
  return &k->ap[aperture];
}

long long apz_m_comb_late(int h, int aperture) {
  return aperture_of(h, aperture, "apz_m_comb_late")->late;
}

long long apz_m_comb_absent(int h, int aperture) {
  return aperture_of(h, aperture, "apz_m_comb_absent")->absent;
}

long long apz_m_comb_absent_runs(int h, int aperture) {
  return aperture_of(h, aperture, "apz_m_comb_absent_runs")->absent_runs;
}

int apz_m_comb_next(int h, int *number) {
  struct comb_context *k = comb_of(h, "apz_m_comb_next");
  *number = k->t;
  return k->t_defined;
}

int apz_m_comb_last(int h, int aperture, int *number) {
  const struct comb_aperture *p = aperture_of(h, aperture, "apz_m_comb_last");
  *number = p->last;
  return p->last_defined;
}

long long apz_m_comb_case(int h, int which) {
  struct comb_context *k = comb_of(h, "apz_m_comb_case");
  apz_check_range("apz_m_comb_case", "case", which, 0, APZ_COMB_CASES - 1);
  return k->cases[which];
}

int apz_m_comb_cases(void) {
  return APZ_COMB_CASES;
}

const char *apz_m_comb_case_name(int which) {
  static const char *const names[APZ_COMB_CASES] = {
      "stored",         "late not after the last",  "late before the next beat",
      "late outside the buffer",  "late, number held",        "ignored, aperture disabled",
      "left complete",
      "left, absent shown", "left by the 32-beat rule", "left by the 32-beat rule, one silent",
      "left complete at the 32-beat limit",
      "lane shift with the held beat", "lane shift, held beat missing", "number wrap",
      "number jump",    "timebase set by several",  "absent run",
      "stored 31 ahead", "stored 63 ahead",         "left behind an earlier beat",
      "restart",        "reset cycle",              "beat in the first cycle after a restart",
      "left before a restart, on the output after it", "dropped by a reset",
      "late beat dropped by a reset",
      "absent run cut by a restart"};
  apz_check_range("apz_m_comb_case_name", "case", which, 0, APZ_COMB_CASES - 1);
  return names[which];
}
