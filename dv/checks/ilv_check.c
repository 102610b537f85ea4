#include <stdio.h>
#include <string.h>

#define N_CODED 15120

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
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
