#ifndef ENM_REF_DECODER_H
#define ENM_REF_DECODER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ENM_PAYLOAD_BITS 1024
#define ENM_CRC_BITS 24
#define ENM_INFO_BITS (ENM_PAYLOAD_BITS + ENM_CRC_BITS)
#define ENM_NUM_STEPS (ENM_INFO_BITS + 6)
#define ENM_NUM_POSITIONS (3 * ENM_NUM_STEPS)
#define ENM_NUM_STATES 64
#define ENM_PAYLOAD_WORDS 32
#define ENM_CAND_WORDS 33
#define ENM_LIST_SIZE 4
#define ENM_LLR_MAX 31
#define ENM_MAX_INC_LEN 1318
#define ENM_CRC_POLY 0x864CFBu
#define ENM_CRC_INIT 0xFFFFFFu

typedef struct {
    int pass;
    int rank;
    uint32_t payload[ENM_PAYLOAD_WORDS];

    /* per candidate, in rank order; entries past `paths` are unused */
    int paths;
    int crc_ok[ENM_LIST_SIZE];
    int div_step[ENM_LIST_SIZE];
    int div_state[ENM_LIST_SIZE];
    int parent[ENM_LIST_SIZE];
    int value[ENM_LIST_SIZE];
    uint32_t words[ENM_LIST_SIZE][ENM_CAND_WORDS];
} enm_decode_result;

/* frame and code */
uint32_t enm_crc24(const uint8_t *bits, int count);
void enm_frame_bits(const uint32_t payload[ENM_PAYLOAD_WORDS], uint8_t u[ENM_NUM_STEPS]);
void enm_encode(const uint8_t u[ENM_NUM_STEPS], uint8_t code[ENM_NUM_POSITIONS]);
int enm_position_inc(int position);
int enm_inc_len(int inc);
int enm_inc_positions(int inc, uint16_t *positions);
int enm_ilv_index(int inc, int i);
int enm_tx_increment(const uint32_t payload[ENM_PAYLOAD_WORDS], int inc, uint8_t *bits);

/* receive side */
int enm_scale_llr(int x, int scale);
int enm_combine_llr(int a, int b);
void enm_combine_increment(int8_t soft[ENM_NUM_POSITIONS], int inc, const int8_t *llr);

/* decoder */
int enm_decode(const int8_t llr[ENM_NUM_POSITIONS], unsigned mask, enm_decode_result *result);

/* every path of a frame of `steps` steps, without the crc, bits as [paths][steps] */
int enm_list_paths(const int8_t *llr, unsigned mask, int steps, uint8_t *bits, int *value,
                   int *div_step, int *div_state);

#ifdef __cplusplus
}
#endif

#endif
