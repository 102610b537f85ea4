#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define N_CODED 15120
#define WIN_LEN 32

static int passed;
static int failed;

static void check(int ok, const char *what)
{
    if (ok) {
        passed++;
    } else {
        failed++;
        if (failed < 20)
            printf("FAIL %s\n", what);
    }
}

static int qpp(long x)
{
    return (int)((11 * x + 210 * x * x) % N_CODED);
}

/* every position in the set falls into its own bank */
static int distinct_banks(const int *pos, int count, int banks)
{
    unsigned char used[64];
    memset(used, 0, sizeof used);
    for (int i = 0; i < count; i++) {
        int bank = pos[i] % banks;
        if (used[bank])
            return 0;
        used[bank] = 1;
    }
    return 1;
}

static void check_bijection(void)
{
    static unsigned char seen[N_CODED];
    int ok = 1;
    memset(seen, 0, sizeof seen);
    for (int x = 0; x < N_CODED; x++) {
        int y = qpp(x);
        if (seen[y])
            ok = 0;
        seen[y] = 1;
    }
    check(ok, "qpp is a bijection");

    const int moduli[] = {4, 16, 48};
    for (int b = 0; b < 3; b++) {
        int ok_mod = 1;
        for (int x = 0; x < N_CODED; x++)
            if (qpp(x) % moduli[b] != qpp(x % moduli[b]) % moduli[b])
                ok_mod = 0;
        check(ok_mod, "qpp residue depends on x residue only");
    }
    int identity = 1;
    for (int x = 0; x < N_CODED; x++)
        if (qpp(x) % 4 != x % 4)
            identity = 0;
    check(identity, "qpp keeps x mod 4");

    int incremental = 1;
    int y = 0;
    int delta = (11 + 210) % N_CODED;
    for (int x = 0; x < N_CODED; x++) {
        if (y != qpp(x))
            incremental = 0;
        y = (y + delta) % N_CODED;
        delta = (delta + 420) % N_CODED;
    }
    check(incremental, "incremental qpp recurrence");
}

/* inner side: one symbol of every segment per cycle, segments in lockstep */
static void check_inner(int m, int banks)
{
    int symbols = N_CODED / m;
    int segments = (m <= 6) ? (64 >> m) : 1;
    int seg_len = symbols / segments;
    int ok = (seg_len * segments == symbols);
    for (int k = 0; k < seg_len; k++) {
        int pos[16];
        int count = 0;
        for (int t = 0; t < segments; t++)
            for (int i = 0; i < m; i++)
                pos[count++] = m * (t * seg_len + k) + i;
        if (!distinct_banks(pos, count, banks))
            ok = 0;
    }
    char what[96];
    snprintf(what, sizeof what, "inner access sets M=%d banks=%d", 1 << m, banks);
    check(ok, what);
}

/* outer side: one trellis step of every engine per cycle, engines in lockstep */
static void check_outer(int rate23, int engines, int banks)
{
    int steps = rate23 ? 10080 : 7560;
    int seg_len = (steps + engines - 1) / engines;
    int ok = !(rate23 && (seg_len % 2));
    int covered = 0;
    for (int j = 0; j < seg_len; j++) {
        int pos[32];
        int count = 0;
        for (int e = 0; e < engines; e++) {
            int s = seg_len * e + j;
            if (s >= steps)
                continue;
            if (!rate23) {
                pos[count++] = qpp(2 * s);
                pos[count++] = qpp(2 * s + 1);
                covered += 2;
            } else if (s % 2 == 0) {
                pos[count++] = qpp(3 * (s / 2));
                pos[count++] = qpp(3 * (s / 2) + 1);
                covered += 2;
            } else {
                pos[count++] = qpp(3 * (s / 2) + 2);
                covered += 1;
            }
        }
        if (!distinct_banks(pos, count, banks))
            ok = 0;
    }
    char what[96];
    snprintf(what, sizeof what, "outer access sets rate=%s engines=%d banks=%d",
             rate23 ? "2/3" : "1/2", engines, banks);
    check(ok && covered == N_CODED, what);
}


/*
 * Parked writes in front of a packed bank. Passes run back to back on one slot (inner, outer,
 * inner), each the next cycle after the last write of the one before, with the beta-pass writes
 * of a window starting every latency from 0 to 2 * WIN_LEN - 1 cycles after its forward pass.
 * The park keeps PACK + 1 entries and sends its lowest entry outside the read's word to the
 * bank; a new write replaces a parked one of the same address, else takes the lowest free entry.
 * The 48-bank build keeps its banks in flops and is checked as if it were packed like the
 * 16-bank one.
 */
#define PACK 4
#define ENTRIES (PACK + 1)
#define MAX_CYCLES 5200
#define MAX_LANES 32

typedef struct {
    int cycles;
    short rd[MAX_CYCLES][MAX_LANES];
    short wr[MAX_CYCLES][MAX_LANES];
} pass_t;

typedef struct {
    int valid[ENTRIES];
    int addr[ENTRIES];
    int data[ENTRIES];
} park_t;

static pass_t pass_buf[3];
static long raw_pairs[2];
static int worst_park;

static void pass_clear(pass_t *p)
{
    p->cycles = 0;
    for (int c = 0; c < MAX_CYCLES; c++)
        for (int n = 0; n < MAX_LANES; n++)
            p->rd[c][n] = p->wr[c][n] = -1;
}

static void put(short slots[MAX_LANES], int pos)
{
    for (int n = 0; n < MAX_LANES; n++) {
        if (slots[n] < 0) {
            slots[n] = (short)pos;
            return;
        }
    }
    fprintf(stderr, "ilv_check: more than %d accesses in a cycle\n", MAX_LANES);
    exit(2);
}

/* forward reads step by step, backward writes window by window, a short last window waits */
static void schedule(pass_t *p, int seg_len, int step_cycles, int latency,
                     int (*positions)(int step, int *pos, void *cfg), void *cfg)
{
    int pos[MAX_LANES];
    int windows = (seg_len + WIN_LEN - 1) / WIN_LEN;
    int bwd_free = 0;
    pass_clear(p);
    for (int k = 0; k < seg_len; k++) {
        int count = positions(k, pos, cfg);
        for (int i = 0; i < count; i++)
            put(p->rd[k * step_cycles], pos[i]);
    }
    for (int w = 0; w < windows; w++) {
        int base = w * WIN_LEN;
        int end = (base + WIN_LEN < seg_len) ? base + WIN_LEN : seg_len;
        int start = end * step_cycles;
        if (start < bwd_free)
            start = bwd_free;
        for (int k = end - 1; k >= base; k--) {
            int cycle = start + (end - 1 - k) * step_cycles + latency;
            int count = positions(k, pos, cfg);
            if (cycle >= MAX_CYCLES) {
                fprintf(stderr, "ilv_check: pass longer than %d cycles\n", MAX_CYCLES);
                exit(2);
            }
            for (int i = 0; i < count; i++)
                put(p->wr[cycle], pos[i]);
            if (cycle + 1 > p->cycles)
                p->cycles = cycle + 1;
        }
        bwd_free = start + (end - base) * step_cycles;
    }
}

typedef struct {
    int m;
    int segments;
    int seg_len;
} inner_cfg_t;

typedef struct {
    int rate23;
    int engines;
    int steps;
    int seg_len;
} outer_cfg_t;

static int inner_positions(int k, int *pos, void *cfg)
{
    inner_cfg_t *c = cfg;
    int count = 0;
    for (int t = 0; t < c->segments; t++)
        for (int i = 0; i < c->m; i++)
            pos[count++] = c->m * (t * c->seg_len + k) + i;
    return count;
}

static int outer_positions(int j, int *pos, void *cfg)
{
    outer_cfg_t *c = cfg;
    int count = 0;
    for (int e = 0; e < c->engines; e++) {
        int s = c->seg_len * e + j;
        if (s >= c->steps)
            continue;
        if (!c->rate23) {
            pos[count++] = qpp(2 * s);
            pos[count++] = qpp(2 * s + 1);
        } else if (s % 2 == 0) {
            pos[count++] = qpp(3 * (s / 2));
            pos[count++] = qpp(3 * (s / 2) + 1);
        } else {
            pos[count++] = qpp(3 * (s / 2) + 2);
        }
    }
    return count;
}

/* one bank for one cycle; returns 0 on a fault */
static int park_cycle(park_t *park, int *ram, const int *golden, int raddr, int waddr, int wdata)
{
    int ok = 1;
    int pick = -1;
    int same = -1;
    int used = 0;

    /* read: a parked entry of the address first, else the bank */
    if (raddr >= 0) {
        int value = ram[raddr];
        for (int i = 0; i < ENTRIES; i++)
            if (park->valid[i] && park->addr[i] == raddr)
                value = park->data[i];
        if (value != golden[raddr])
            ok = 0;
    }

    /* bank write from the lowest entry clear of the read's word */
    for (int i = 0; i < ENTRIES && pick < 0; i++)
        if (park->valid[i] && (raddr < 0 || park->addr[i] / PACK != raddr / PACK))
            pick = i;
    if (pick >= 0) {
        if (raddr >= 0 && park->addr[pick] / PACK == raddr / PACK)
            ok = 0;
        ram[park->addr[pick]] = park->data[pick];
        park->valid[pick] = 0;
    }

    /* new write */
    if (waddr >= 0) {
        for (int i = 0; i < ENTRIES; i++)
            if ((park->valid[i] || i == pick) && park->addr[i] == waddr && same < 0)
                same = i;
        if (same < 0)
            for (int i = 0; i < ENTRIES && same < 0; i++)
                if (!park->valid[i])
                    same = i;
        if (same < 0)
            ok = 0;
        else {
            park->valid[same] = 1;
            park->addr[same] = waddr;
            park->data[same] = wdata;
        }
    }
    for (int i = 0; i < ENTRIES; i++)
        used += park->valid[i];
    if (used > worst_park)
        worst_park = used;
    return ok;
}

/* three passes on one slot; returns the number of faults */
static int run_passes(int banks, int passes, int side_of[])
{
    static int ram[N_CODED];
    static int golden[N_CODED];
    static park_t park[48];
    int depth = N_CODED / banks;
    int faults = 0;
    int data = 1;
    memset(ram, 0, sizeof ram);
    memset(golden, 0, sizeof golden);
    memset(park, 0, sizeof park);
    for (int p = 0; p < passes; p++) {
        pass_t *ps = &pass_buf[p];
        for (int c = 0; c < ps->cycles + ENTRIES + 1; c++) {
            int raddr[48];
            int waddr[48];
            int wdata[48];
            for (int b = 0; b < banks; b++)
                raddr[b] = waddr[b] = -1;
            for (int n = 0; n < MAX_LANES && c < ps->cycles; n++) {
                if (ps->rd[c][n] >= 0)
                    raddr[ps->rd[c][n] % banks] = ps->rd[c][n] / banks;
                if (ps->wr[c][n] >= 0) {
                    waddr[ps->wr[c][n] % banks] = ps->wr[c][n] / banks;
                    wdata[ps->wr[c][n] % banks] = data++;
                }
            }
            for (int b = 0; b < banks; b++) {
                int *bank_ram = ram + b * depth;
                int *bank_golden = golden + b * depth;
                if (raddr[b] >= 0 && waddr[b] >= 0 && raddr[b] / PACK == waddr[b] / PACK)
                    raw_pairs[side_of[p]]++;
                if (!park_cycle(&park[b], bank_ram, bank_golden, raddr[b], waddr[b], wdata[b]))
                    faults++;
                if (waddr[b] >= 0)
                    bank_golden[waddr[b]] = wdata[b];
            }
        }
        /* the park drains in the idle cycles that follow the last write */
        for (int b = 0; b < banks; b++)
            for (int i = 0; i < ENTRIES; i++)
                if (park[b].valid[i])
                    faults++;
    }
    return faults;
}

static void check_parked_writes(int m, int rate23, int engines)
{
    int banks = (engines == 16) ? 48 : 16;
    inner_cfg_t in;
    outer_cfg_t ol;
    int side_of[3] = {0, 1, 0};
    int faults = 0;
    in.m = m;
    in.segments = (m <= 6) ? (64 >> m) : 1;
    in.seg_len = N_CODED / m / in.segments;
    ol.rate23 = rate23;
    ol.engines = engines;
    ol.steps = rate23 ? 10080 : 7560;
    ol.seg_len = (ol.steps + engines - 1) / engines;
    for (int latency = 0; latency < 2 * WIN_LEN; latency++) {
        schedule(&pass_buf[0], in.seg_len, (m == 7) ? 2 : 1, latency, inner_positions, &in);
        schedule(&pass_buf[1], ol.seg_len, 1, latency, outer_positions, &ol);
        pass_buf[2] = pass_buf[0];
        faults += run_passes(banks, 3, side_of);
    }
    char what[128];
    snprintf(what, sizeof what, "parked writes M=%d rate=%s engines=%d banks=%d", 1 << m,
             rate23 ? "2/3" : "1/2", engines, banks);
    check(faults == 0, what);
}

/* any traffic: random reads and writes crowded into a few words of one bank */
static void check_parked_random(unsigned seed)
{
    static int ram[945];
    static int golden[945];
    park_t park;
    unsigned state = seed;
    int faults = 0;
    memset(ram, 0, sizeof ram);
    memset(golden, 0, sizeof golden);
    memset(&park, 0, sizeof park);
    for (int c = 0; c < 400000; c++) {
        int raddr = -1;
        int waddr = -1;
        int base;
        state = state * 1103515245u + 12345u;
        base = (int)((state >> 8) % 3) * PACK + (int)((state >> 20) % 8) * 64;
        if ((state >> 4) % 8 != 0)
            raddr = base + (int)((state >> 12) % (3 * PACK)) % (945 - base);
        state = state * 1103515245u + 12345u;
        if ((state >> 4) % 8 != 0)
            waddr = base + (int)((state >> 12) % (3 * PACK)) % (945 - base);
        if (waddr == raddr)
            waddr = -1;
        if (!park_cycle(&park, ram, golden, raddr, waddr, c + 1))
            faults++;
        if (waddr >= 0)
            golden[waddr] = c + 1;
    }
    char what[96];
    snprintf(what, sizeof what, "parked writes under random traffic, seed %u", seed);
    check(faults == 0, what);
}

int main(void)
{
    check_bijection();
    for (int m = 4; m <= 7; m++) {
        check_inner(m, 16);
        check_inner(m, 48);
    }
    const int engines[] = {4, 8, 16};
    for (int r = 0; r < 2; r++)
        for (int e = 0; e < 3; e++)
            check_outer(r, engines[e], engines[e] == 16 ? 48 : 16);
    for (int m = 4; m <= 7; m++)
        for (int r = 0; r < 2; r++)
            for (int e = 0; e < 3; e++)
                check_parked_writes(m, r, engines[e]);
    printf("same-word read and write without parking: %ld inner, %ld outer\n", raw_pairs[0],
           raw_pairs[1]);
    printf("parked writes on the pass schedules: at most %d of %d entries in use\n", worst_park,
           ENTRIES);
    worst_park = 0;
    for (unsigned seed = 1; seed <= 4; seed++)
        check_parked_random(seed);
    printf("parked writes under random traffic: at most %d of %d entries in use\n", worst_park,
           ENTRIES);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
