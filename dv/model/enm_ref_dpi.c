#include <stdint.h>
#include <string.h>

#include "enm_ref_decoder.h"

/*
 * Fixed-size unpacked arrays arrive as pointers to their first element, with
 * byte as char and int as int, so no svdpi.h type is needed. Verilator builds
 * C sources as C++, hence the C linkage block.
 */

#ifdef __cplusplus
extern "C" {
#endif

int enm_ref_decode(const char *llr, int mask, int *rank, unsigned int *payload, int *crc_ok,
                   int *div_step)
{
    enm_decode_result result;
    int pass = enm_decode((const int8_t *)llr, (unsigned)mask, &result);
    *rank = result.rank;
    memcpy(payload, result.payload, sizeof result.payload);
    for (int k = 0; k < ENM_LIST_SIZE; k++) {
        crc_ok[k] = result.crc_ok[k];
        div_step[k] = result.div_step[k];
    }
    return pass;
}

int enm_ref_decode_words(const char *llr, int mask, unsigned int *words)
{
    enm_decode_result result;
    enm_decode((const int8_t *)llr, (unsigned)mask, &result);
    memcpy(words, result.words, sizeof result.words);
    return result.paths;
}

unsigned int enm_ref_crc24(const unsigned int *payload)
{
    uint8_t u[ENM_NUM_STEPS];
    enm_frame_bits(payload, u);
    return enm_crc24(u, ENM_PAYLOAD_BITS);
}

int enm_ref_tx_increment(const unsigned int *payload, int inc, char *bits)
{
    uint8_t coded[ENM_MAX_INC_LEN];
    int length = enm_tx_increment(payload, inc, coded);
    memset(bits, 0, ENM_MAX_INC_LEN);
    for (int i = 0; i < length; i++)
        bits[i] = (char)coded[i];
    return length;
}

int enm_ref_inc_len(int inc)
{
    return enm_inc_len(inc);
}

int enm_ref_ilv_index(int inc, int i)
{
    if (inc < 0 || inc >= 5 || i < 0 || i >= enm_inc_len(inc))
        return -1;
    return enm_ilv_index(inc, i);
}

char enm_ref_scale_llr(char x, unsigned char scale)
{
    return (char)enm_scale_llr((int8_t)x, scale);
}

char enm_ref_combine_llr(char a, char b)
{
    return (char)enm_combine_llr((int8_t)a, (int8_t)b);
}

void enm_ref_combine_increment(char *soft, int inc, const char *llr)
{
    if (inc < 0 || inc >= 5)
        return;
    enm_combine_increment((int8_t *)soft, inc, (const int8_t *)llr);
}

#ifdef __cplusplus
}
#endif
