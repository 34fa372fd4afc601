#include "enm_ref_decoder.h"

#include <stdlib.h>
#include <string.h>

#include "enm_code_tables.h"

#define PM_MASK 0xFFF
#define PM_INIT_OTHER 1024
#define DIFF_MAX 63
#define FIRST_OFFERED_STEP 6
#define LIST_ENTRIES (ENM_LIST_SIZE - 1)

static const int generators[3] = {0133, 0171, 0165};

static int parity(int x)
{
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return x & 1;
}

static int code_bit(int input, int register_state, int output)
{
    return parity(((input << 6) | register_state) & generators[output]);
}

/* frame and code */

uint32_t enm_crc24(const uint8_t *bits, int count)
{
    uint32_t reg = ENM_CRC_INIT;
    for (int i = 0; i < count; i++) {
        uint32_t feedback = ((reg >> 23) ^ bits[i]) & 1;
        reg = (reg << 1) & 0xFFFFFF;
        if (feedback)
            reg ^= ENM_CRC_POLY;
    }
    return reg;
}

void enm_frame_bits(const uint32_t payload[ENM_PAYLOAD_WORDS], uint8_t u[ENM_NUM_STEPS])
{
    for (int i = 0; i < ENM_PAYLOAD_BITS; i++)
        u[i] = (payload[i / 32] >> (i % 32)) & 1;

    uint32_t crc = enm_crc24(u, ENM_PAYLOAD_BITS);
    for (int i = 0; i < ENM_CRC_BITS; i++)
        u[ENM_PAYLOAD_BITS + i] = (crc >> (23 - i)) & 1;

    for (int i = ENM_INFO_BITS; i < ENM_NUM_STEPS; i++)
        u[i] = 0;
}

void enm_encode(const uint8_t u[ENM_NUM_STEPS], uint8_t code[ENM_NUM_POSITIONS])
{
    int reg = 0;
    for (int t = 0; t < ENM_NUM_STEPS; t++) {
        for (int j = 0; j < 3; j++)
            code[3 * t + j] = code_bit(u[t], reg, j);
        reg = (u[t] << 5) | (reg >> 1);
    }
}

int enm_position_inc(int position)
{
    return enm_code_punct_inc[position % ENM_PERIOD_POSITIONS];
}

int enm_inc_len(int inc)
{
    if (inc < 0 || inc >= ENM_NUM_INCS)
        return 0;
    return enm_code_inc_len[inc];
}

int enm_inc_positions(int inc, uint16_t *positions)
{
    int count = 0;
    for (int position = 0; position < ENM_NUM_POSITIONS; position++)
        if (enm_position_inc(position) == inc)
            positions[count++] = (uint16_t)position;
    return count;
}

int enm_ilv_index(int inc, int i)
{
    int length = enm_code_inc_len[inc];
    return (int)(((long)enm_code_ilv_start[inc] + (long)enm_code_ilv_step[inc] * i) % length);
}

int enm_tx_increment(const uint32_t payload[ENM_PAYLOAD_WORDS], int inc, uint8_t *bits)
{
    uint8_t u[ENM_NUM_STEPS];
    uint8_t code[ENM_NUM_POSITIONS];
    uint16_t positions[ENM_MAX_INC_LEN];

    if (inc < 0 || inc >= ENM_NUM_INCS)
        return 0;
    enm_frame_bits(payload, u);
    enm_encode(u, code);
    int length = enm_inc_positions(inc, positions);
    for (int i = 0; i < length; i++)
        bits[i] = code[positions[enm_ilv_index(inc, i)]];
    return length;
}

/* receive side */

int enm_scale_llr(int x, int scale)
{
    int magnitude = x < 0 ? -x : x;
    int y = (magnitude * scale + 128) >> 8;
    if (y > ENM_LLR_MAX)
        y = ENM_LLR_MAX;
    return x < 0 ? -y : y;
}

int enm_combine_llr(int a, int b)
{
    int sum = a + b;
    if (sum > ENM_LLR_MAX)
        return ENM_LLR_MAX;
    if (sum < -ENM_LLR_MAX)
        return -ENM_LLR_MAX;
    return sum;
}

void enm_combine_increment(int8_t soft[ENM_NUM_POSITIONS], int inc, const int8_t *llr)
{
    uint16_t positions[ENM_MAX_INC_LEN];
    int length = enm_inc_positions(inc, positions);
    for (int i = 0; i < length; i++) {
        int position = positions[enm_ilv_index(inc, i)];
        soft[position] = (int8_t)enm_combine_llr(soft[position], llr[i]);
    }
}

/* forward pass */

typedef struct {
    uint8_t decision[ENM_NUM_STEPS][ENM_NUM_STATES];
    uint8_t diff[ENM_NUM_STEPS][ENM_NUM_STATES];
} trellis;

static void forward(const int8_t *llr, unsigned mask, int steps, trellis *tr)
{
    int metric[ENM_NUM_STATES];
    int next[ENM_NUM_STATES];
    int codeword[ENM_NUM_STATES][2];

    for (int n = 0; n < ENM_NUM_STATES; n++)
        for (int b = 0; b < 2; b++) {
            int p = ((n << 1) & (ENM_NUM_STATES - 1)) | b;
            codeword[n][b] = 0;
            for (int j = 0; j < 3; j++)
                codeword[n][b] |= code_bit(n >> 5, p, j) << j;
        }

    metric[0] = 0;
    for (int n = 1; n < ENM_NUM_STATES; n++)
        metric[n] = PM_INIT_OTHER;

    for (int t = 0; t < steps; t++) {
        int l[3];
        for (int j = 0; j < 3; j++) {
            int position = 3 * t + j;
            l[j] = ((mask >> enm_position_inc(position)) & 1) ? llr[position] : 0;
        }

        int bm[8];
        for (int word = 0; word < 8; word++) {
            bm[word] = 0;
            for (int j = 0; j < 3; j++) {
                int hard = l[j] < 0;
                if (((word >> j) & 1) != hard)
                    bm[word] += hard ? -l[j] : l[j];
            }
        }

        for (int n = 0; n < ENM_NUM_STATES; n++) {
            int m[2];
            for (int b = 0; b < 2; b++) {
                int p = ((n << 1) & (ENM_NUM_STATES - 1)) | b;
                m[b] = (metric[p] + bm[codeword[n][b]]) & PM_MASK;
            }

            int d = (m[1] - m[0]) & PM_MASK;
            if (d & 0x800)
                d -= 0x1000;
            int decision = d < 0;
            int magnitude = d < 0 ? -d : d;
            next[n] = m[decision];
            tr->decision[t][n] = (uint8_t)decision;
            tr->diff[t][n] = (uint8_t)(magnitude > DIFF_MAX ? DIFF_MAX : magnitude);
        }
        memcpy(metric, next, sizeof metric);
    }
}

/* list decoding */

typedef struct {
    int value;
    int path;
    int step;
    int state;
} candidate;

typedef struct {
    candidate entry[LIST_ENTRIES];
    int count;
} candidate_list;

typedef struct {
    trellis tr;
    int steps;
    candidate_list list;
    uint8_t bits[ENM_LIST_SIZE][ENM_NUM_STEPS];
    candidate taken[ENM_LIST_SIZE];
} list_decoder;

static void offer(candidate_list *list, candidate c)
{
    int at = 0;
    while (at < list->count && list->entry[at].value <= c.value)
        at++;
    if (at >= LIST_ENTRIES)
        return;
    int last = list->count < LIST_ENTRIES ? list->count : LIST_ENTRIES - 1;
    for (int i = last; i > at; i--)
        list->entry[i] = list->entry[i - 1];
    list->entry[at] = c;
    if (list->count < LIST_ENTRIES)
        list->count++;
}

static candidate take(candidate_list *list)
{
    candidate first = list->entry[0];
    for (int i = 1; i < list->count; i++)
        list->entry[i - 1] = list->entry[i];
    list->count--;
    return first;
}

/*
 * Nodes below the step where a later path meets its parent's route are
 * offered as well. The parent offered the same nodes, but taking one from the
 * later path keeps the later path's own competitor branches above it, so it
 * is a different path and may be one of the four best.
 */
static void trace(const trellis *tr, uint8_t *bits, int step, int state, int path, int base,
                  int offering, candidate_list *list)
{
    for (int t = step; t >= 0; t--) {
        bits[t] = (uint8_t)(state >> 5);
        if (offering && t >= FIRST_OFFERED_STEP) {
            candidate c = {base + tr->diff[t][state], path, t, state};
            offer(list, c);
        }
        state = ((state << 1) & (ENM_NUM_STATES - 1)) | tr->decision[t][state];
    }
}

/* path k from the first list entry, or path 1; 0 when the list is empty */
static int next_path(list_decoder *dec, int k)
{
    const trellis *tr = &dec->tr;
    int offering = k < ENM_LIST_SIZE - 1;

    if (k == 0) {
        candidate top = {0, -1, dec->steps, 0};
        dec->taken[0] = top;
        trace(tr, dec->bits[0], dec->steps - 1, 0, 0, 0, offering, &dec->list);
        return 1;
    }
    if (dec->list.count == 0)
        return 0;

    candidate c = take(&dec->list);
    int survivor = ((c.state << 1) & (ENM_NUM_STATES - 1)) | tr->decision[c.step][c.state];
    dec->taken[k] = c;
    memcpy(dec->bits[k], dec->bits[c.path], (size_t)dec->steps);
    trace(tr, dec->bits[k], c.step - 1, survivor ^ 1, k, c.value, offering, &dec->list);
    return 1;
}

static list_decoder *start_decoder(const int8_t *llr, unsigned mask, int steps)
{
    list_decoder *dec = (list_decoder *)malloc(sizeof *dec);
    if (dec == NULL)
        return NULL;
    dec->steps = steps;
    dec->list.count = 0;
    forward(llr, mask, steps, &dec->tr);
    return dec;
}

static void candidate_words(const uint8_t *bits, uint32_t words[ENM_CAND_WORDS])
{
    memset(words, 0, ENM_CAND_WORDS * sizeof words[0]);
    for (int i = 0; i < ENM_INFO_BITS; i++)
        words[i / 32] |= (uint32_t)bits[i] << (i % 32);
}

int enm_decode(const int8_t llr[ENM_NUM_POSITIONS], unsigned mask, enm_decode_result *result)
{
    memset(result, 0, sizeof *result);
    for (int k = 0; k < ENM_LIST_SIZE; k++) {
        result->div_step[k] = -1;
        result->div_state[k] = -1;
        result->parent[k] = -1;
    }

    list_decoder *dec = start_decoder(llr, mask, ENM_NUM_STEPS);
    if (dec == NULL)
        return -1;

    for (int k = 0; k < ENM_LIST_SIZE && next_path(dec, k); k++) {
        if (k > 0) {
            result->div_step[k] = dec->taken[k].step;
            result->div_state[k] = dec->taken[k].state;
            result->parent[k] = dec->taken[k].path + 1;
            result->value[k] = dec->taken[k].value;
        }

        result->paths = k + 1;
        candidate_words(dec->bits[k], result->words[k]);
        result->crc_ok[k] = enm_crc24(dec->bits[k], ENM_INFO_BITS) == 0;
        if (result->crc_ok[k]) {
            result->pass = 1;
            result->rank = k + 1;
            memcpy(result->payload, result->words[k], sizeof result->payload);
            break;
        }
    }

    free(dec);
    return result->pass;
}

int enm_list_paths(const int8_t *llr, unsigned mask, int steps, uint8_t *bits, int *value,
                   int *div_step, int *div_state)
{
    if (steps <= FIRST_OFFERED_STEP || steps > ENM_NUM_STEPS)
        return -1;

    list_decoder *dec = start_decoder(llr, mask, steps);
    if (dec == NULL)
        return -1;

    int paths = 0;
    while (paths < ENM_LIST_SIZE && next_path(dec, paths)) {
        memcpy(bits + (size_t)paths * (size_t)steps, dec->bits[paths], (size_t)steps);
        value[paths] = dec->taken[paths].value;
        div_step[paths] = paths > 0 ? dec->taken[paths].step : -1;
        div_state[paths] = paths > 0 ? dec->taken[paths].state : -1;
        paths++;
    }

    free(dec);
    return paths;
}
