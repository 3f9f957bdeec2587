/* ============================================================================
 * red_ref.c : reference lane sums of the reduction engine, through DPI-C
 * ============================================================================
 *
 * Written from Waratah-NoC Interface Specification section 14.1. OP 1 is an
 * IEEE 754 binary32 add in round-to-nearest-even on the host, with each
 * subnormal input taken as a zero of its sign, a result below 2^-126 in
 * magnitude returned as a zero of its sign, and every NaN result replaced by
 * the quiet NaN 0x7FC00000. OP 0 is a 32-bit wrapping add. The host's
 * rounding mode is its default, round to nearest even, which nothing in the
 * simulation changes.
 */

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t flush(uint32_t bits)
{
    /* Exponent field zero: zero or subnormal, kept as a zero of its sign */
    if ((bits & 0x7F800000u) == 0) return bits & 0x80000000u;
    return bits;
}

static int is_nan(uint32_t bits)
{
    return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x007FFFFFu) != 0;
}

unsigned int red_ref_fadd(unsigned int a, unsigned int b)
{
    volatile float fa, fb, fs;
    uint32_t ua = flush(a), ub = flush(b), us;
    memcpy((void *)&fa, &ua, 4);
    memcpy((void *)&fb, &ub, 4);
    fs = fa + fb;
    memcpy(&us, (const void *)&fs, 4);
    if (is_nan(us)) return 0x7FC00000u;
    return flush(us);
}

unsigned int red_ref_iadd(unsigned int a, unsigned int b)
{
    return (unsigned int)((uint32_t)a + (uint32_t)b);
}

/* One lane of wn_red_alu: present bits pick the sum, one side, or zero */
unsigned int red_ref_lane(int op, unsigned int old_v, int old_p, unsigned int in_v, int in_p)
{
    if (old_p && in_p) return op ? red_ref_fadd(old_v, in_v) : red_ref_iadd(old_v, in_v);
    if (old_p) return old_v;
    if (in_p) return in_v;
    return 0;
}

/* Bits of a small integer as binary32, for FP32 sums that are exact in any
 * order of addition */
unsigned int red_ref_itof(int k)
{
    float f = (float)k;
    uint32_t u;
    memcpy(&u, &f, 4);
    return u;
}

#ifdef __cplusplus
}
#endif
