#include <stdint.h>
#include <string.h>

#define STATES 64
#define PHASES 8
#define POSITIONS 24
#define NODES (STATES * PHASES)
#define INF 0x3fffffff
#define WEIGHTS 32

static const int generators[3] = {0133, 0171, 0165};

static int parity(int x)
{
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return x & 1;
}

/* output weight of the branch leaving state p with input u at phase t */
static void branch_weights(uint32_t keep, int weight[PHASES][STATES][2])
{
    for (int t = 0; t < PHASES; t++)
        for (int p = 0; p < STATES; p++)
            for (int u = 0; u < 2; u++) {
                int reg = (u << 6) | p;
                int w = 0;
                for (int j = 0; j < 3; j++)
                    if ((keep >> (3 * t + j)) & 1)
                        w += parity(reg & generators[j]);
                weight[t][p][u] = w;
            }
}

static int next_state(int p, int u)
{
    return (u << 5) | (p >> 1);
}

/*
 * A zero-weight cycle other than the zero loop at state 0 exists when the
 * zero-weight subgraph of the period-expanded trellis keeps nodes after
 * repeatedly removing nodes without a zero-weight successor.
 */
int enm_catastrophic(uint32_t keep)
{
    int weight[PHASES][STATES][2];
    int outdeg[NODES];
    int alive[NODES];
    branch_weights(keep, weight);

    for (int t = 0; t < PHASES; t++)
        for (int p = 0; p < STATES; p++) {
            int n = 0;
            for (int u = 0; u < 2; u++)
                if (weight[t][p][u] == 0 && !(p == 0 && u == 0))
                    n++;
            outdeg[t * STATES + p] = n;
            alive[t * STATES + p] = 1;
        }

    int changed = 1;
    while (changed) {
        changed = 0;
        for (int node = 0; node < NODES; node++) {
            if (!alive[node] || outdeg[node] != 0)
                continue;
            alive[node] = 0;
            changed = 1;
            int t = node / STATES;
            int n = node % STATES;
            int tp = (t + PHASES - 1) % PHASES;
            for (int b = 0; b < 2; b++) {
                int p = ((n << 1) & (STATES - 1)) | b;
                int u = n >> 5;
                if (weight[tp][p][u] == 0 && !(p == 0 && u == 0) && alive[tp * STATES + p])
                    outdeg[tp * STATES + p]--;
            }
        }
    }

    for (int node = 0; node < NODES; node++)
        if (alive[node])
            return 1;
    return 0;
}

/* free distance over every starting phase, or cap when it is at least cap */
int enm_dfree(uint32_t keep, int cap)
{
    int weight[PHASES][STATES][2];
    int metric[STATES], next[STATES];
    int best = cap;
    branch_weights(keep, weight);

    for (int phase = 0; phase < PHASES; phase++) {
        for (int s = 0; s < STATES; s++)
            metric[s] = INF;
        metric[32] = weight[phase][0][1];
        if (metric[32] >= best)
            continue;

        int t = (phase + 1) % PHASES;
        for (int step = 0; step < NODES * (cap + 1); step++) {
            int any = 0;
            for (int s = 0; s < STATES; s++)
                next[s] = INF;
            for (int p = 1; p < STATES; p++) {
                if (metric[p] >= best)
                    continue;
                for (int u = 0; u < 2; u++) {
                    int n = next_state(p, u);
                    int m = metric[p] + weight[t][p][u];
                    if (m < next[n])
                        next[n] = m;
                }
            }
            if (next[0] < best)
                best = next[0];
            next[0] = INF;
            for (int s = 1; s < STATES; s++) {
                if (next[s] >= best)
                    next[s] = INF;
                else
                    any = 1;
            }
            memcpy(metric, next, sizeof metric);
            if (!any)
                break;
            t = (t + 1) % PHASES;
        }
    }
    return best;
}

/*
 * Error events of weight up to wmax, summed over the eight starting phases.
 * count[w] is the number of events and info[w] their total input weight.
 * Returns -1 when the code is catastrophic.
 */
int enm_spectrum(uint32_t keep, int wmax, double *count, double *info)
{
    int weight[PHASES][STATES][2];
    static double paths[STATES][WEIGHTS], ones[STATES][WEIGHTS];
    static double npaths[STATES][WEIGHTS], nones[STATES][WEIGHTS];

    if (wmax >= WEIGHTS || enm_catastrophic(keep))
        return -1;
    branch_weights(keep, weight);
    for (int w = 0; w <= wmax; w++)
        count[w] = info[w] = 0.0;

    for (int phase = 0; phase < PHASES; phase++) {
        memset(paths, 0, sizeof paths);
        memset(ones, 0, sizeof ones);
        int w0 = weight[phase][0][1];
        if (w0 > wmax)
            continue;
        paths[32][w0] = 1.0;
        ones[32][w0] = 1.0;

        int t = (phase + 1) % PHASES;
        for (;;) {
            int any = 0;
            memset(npaths, 0, sizeof npaths);
            memset(nones, 0, sizeof nones);
            for (int p = 1; p < STATES; p++)
                for (int w = 0; w <= wmax; w++) {
                    if (paths[p][w] == 0.0)
                        continue;
                    for (int u = 0; u < 2; u++) {
                        int n = next_state(p, u);
                        int nw = w + weight[t][p][u];
                        if (nw > wmax)
                            continue;
                        npaths[n][nw] += paths[p][w];
                        nones[n][nw] += ones[p][w] + u * paths[p][w];
                    }
                }
            for (int w = 0; w <= wmax; w++) {
                count[w] += npaths[0][w];
                info[w] += nones[0][w];
                npaths[0][w] = nones[0][w] = 0.0;
            }
            for (int s = 1; s < STATES && !any; s++)
                for (int w = 0; w <= wmax; w++)
                    if (npaths[s][w] != 0.0) {
                        any = 1;
                        break;
                    }
            memcpy(paths, npaths, sizeof paths);
            memcpy(ones, nones, sizeof ones);
            if (!any)
                break;
            t = (t + 1) % PHASES;
        }
    }
    return 0;
}

static uint32_t rotate(uint32_t mask, int shift)
{
    return ((mask >> shift) | (mask << (POSITIONS - shift))) & ((1u << POSITIONS) - 1);
}

/*
 * Adds every choice of `size` positions of `free_mask` to `base` and keeps
 * the non-catastrophic choices of the highest free distance. With
 * `canonical` set, only the smallest of the eight rotations of each mask is
 * tried, because a rotation by whole steps only moves the starting phase.
 * The choices are dealt round-robin to `parts` callers, and this call takes
 * share `part`. Returns the number of masks kept, or -1 when `capacity` is
 * too small.
 */
int enm_search(uint32_t base, uint32_t free_mask, int size, int canonical,
               int part, int parts, int cap, uint32_t *kept, int capacity,
               int *dfree_out)
{
    int position[POSITIONS];
    int m = 0;
    for (int q = 0; q < POSITIONS; q++)
        if ((free_mask >> q) & 1)
            position[m++] = q;
    if (size > m || size <= 0)
        return 0;

    int best = 0;
    int nkept = 0;
    uint64_t limit = 1ull << m;
    uint64_t index = 0;
    for (uint64_t c = (1ull << size) - 1; c < limit; index++) {
        uint32_t mask = base;
        for (int i = 0; i < m; i++)
            if ((c >> i) & 1)
                mask |= 1u << position[i];

        int skip = (int)(index % (uint64_t)parts) != part;
        if (canonical)
            for (int r = 1; r < PHASES && !skip; r++)
                if (rotate(mask, 3 * r) < mask)
                    skip = 1;

        if (!skip && enm_dfree(mask, best > 0 ? best : 1) >= best && !enm_catastrophic(mask)) {
            int d = enm_dfree(mask, cap);
            if (d > best) {
                best = d;
                nkept = 0;
            }
            if (d == best) {
                if (nkept >= capacity)
                    return -1;
                kept[nkept++] = mask;
            }
        }

        uint64_t low = c & -c;
        uint64_t ripple = c + low;
        c = (((ripple ^ c) >> 2) / low) | ripple;
    }
    *dfree_out = best;
    return nkept;
}
