/* icterine-psk register map */

#ifndef IPK_REGS_H
#define IPK_REGS_H

#include <stdint.h>

/* Global registers */
#define IPK_ID                 0x0000u
#define IPK_BUILD              0x0004u
#define IPK_IRQ_STATUS         0x0008u
#define IPK_IRQ_ENABLE         0x000Cu
#define IPK_IN_ACCEPTED        0x0010u
#define IPK_IN_DISCARDED       0x0014u
#define IPK_OUT_SYMBOLS        0x0018u
#define IPK_IRQ_CHANNELS0      0x001Cu
#define IPK_IRQ_CHANNELS1      0x0020u

#define IPK_ID_VALUE           0x49504B31u

#define IPK_BUILD_NUM_CH_SHIFT   0
#define IPK_BUILD_NUM_CH_MASK    0x000000FFu
#define IPK_BUILD_MAX_SPS_SHIFT  8
#define IPK_BUILD_MAX_SPS_MASK   0x0000FF00u
#define IPK_BUILD_NUM_HB_SHIFT   16
#define IPK_BUILD_NUM_HB_MASK    0x000F0000u

/* IRQ_STATUS (W1C, CHANNEL read only) and IRQ_ENABLE */
#define IPK_IRQ_CHANNEL        (1u << 0)
#define IPK_IRQ_DISCARD        (1u << 1)
#define IPK_IRQ_REFUSED        (1u << 2)

/* Matched-filter coefficient sets */
#define IPK_COEF_BASE          0x1000u
#define IPK_COEF_SET_STRIDE    0x80u
#define IPK_COEF_SETS          4u
#define IPK_COEF_TAPS          17u
#define IPK_COEF(set, tap)     (IPK_COEF_BASE + IPK_COEF_SET_STRIDE * (uint32_t)(set) + 4u * (uint32_t)(tap))
#define IPK_COEF_MASK          0x0000FFFFu

/* Channel register blocks */
#define IPK_CH_BASE            0x2000u
#define IPK_CH_STRIDE          0x80u
#define IPK_CH(ch, offset)     (IPK_CH_BASE + IPK_CH_STRIDE * (uint32_t)(ch) + (uint32_t)(offset))

#define IPK_CH_CTRL            0x00u
#define IPK_CH_MODE            0x04u
#define IPK_CH_SPS             0x08u
#define IPK_CH_FRAME           0x0Cu
#define IPK_CH_UW0             0x10u
#define IPK_CH_UW1             0x14u
#define IPK_CH_TLOOP           0x18u
#define IPK_CH_CLOOP           0x1Cu
#define IPK_CH_ACQ             0x20u
#define IPK_CH_AGC             0x24u
#define IPK_CH_THRESH          0x28u
#define IPK_CH_STATUS          0x40u
#define IPK_CH_FREQ            0x44u
#define IPK_CH_NOISE           0x48u
#define IPK_CH_AGC_GAIN        0x4Cu
#define IPK_CH_DROP_FRAMES     0x50u
#define IPK_CH_DROP_SYMBOLS    0x54u
#define IPK_CH_SLIPS           0x58u
#define IPK_CH_UW_MISSES       0x5Cu
#define IPK_CH_LOSSES          0x60u
#define IPK_CH_SYMBOLS_OUT     0x64u
#define IPK_CH_IRQ_STATUS      0x68u
#define IPK_CH_IRQ_ENABLE      0x6Cu

/* CTRL */
#define IPK_CTRL_ENABLE        (1u << 0)
#define IPK_CTRL_RESTART       (1u << 1)
#define IPK_CTRL_COMMIT        (1u << 2)

/* MODE */
#define IPK_MODE_MOD_SHIFT         0
#define IPK_MODE_MOD_MASK          0x00000003u
#define IPK_MODE_RRC_SET_SHIFT     4
#define IPK_MODE_RRC_SET_MASK      0x00000030u
#define IPK_MODE_LLR_SHIFT_SHIFT   8
#define IPK_MODE_LLR_SHIFT_MASK    0x00000300u
#define IPK_MODE_MISS_LIMIT_SHIFT  12
#define IPK_MODE_MISS_LIMIT_MASK   0x0000F000u

#define IPK_MOD_BPSK           0u
#define IPK_MOD_QPSK           1u
#define IPK_MOD_8PSK           2u

/* SPS is unsigned Q6.26 */
#define IPK_SPS_FRAC_BITS      26

/* FRAME */
#define IPK_FRAME_LEN_SHIFT    0
#define IPK_FRAME_LEN_MASK     0x00001FFFu
#define IPK_FRAME_UW_LEN_SHIFT 16
#define IPK_FRAME_UW_LEN_MASK  0x007F0000u

/* TLOOP and CLOOP */
#define IPK_LOOP_KP_SHIFT      0
#define IPK_LOOP_KP_MASK       0x0000FFFFu
#define IPK_LOOP_KI_SHIFT      16
#define IPK_LOOP_KI_MASK       0xFFFF0000u

/* Loop gain field: value = M * 2^-(E + 8) */
#define IPK_GAIN_MANT_SHIFT    0
#define IPK_GAIN_MANT_MASK     0x00FFu
#define IPK_GAIN_EXP_SHIFT     8
#define IPK_GAIN_EXP_MASK      0x1F00u

/* Timing and carrier loop gains for a noise bandwidth BLT */
#define IPK_LOOP_ZETA          0.707
#define IPK_GARDNER_SLOPE      0.5813
#define IPK_CARRIER_SLOPE      6.283185307179586
#define IPK_BLT_T_DEFAULT      0.005
#define IPK_BLT_T_NARROW       0.002
#define IPK_NARROW_ROLLOFF     0.20

/* Gardner slope over its value at roll-off 0.20 */
#define IPK_GARDNER_POINTS     10
static const double ipk_gardner_rolloff[IPK_GARDNER_POINTS][2] = {
    {0.05, 0.220}, {0.10, 0.482}, {0.15, 0.745}, {0.20, 1.000}, {0.25, 1.248},
    {0.30, 1.490}, {0.35, 1.728}, {0.50, 2.413}, {0.75, 3.438}, {1.00, 4.265}};

static inline double ipk_gardner_slope(double rolloff)
{
    int i;

    /* Scale in proportion below the table and hold its last value above it */
    if (rolloff < ipk_gardner_rolloff[0][0])
        return IPK_GARDNER_SLOPE * ipk_gardner_rolloff[0][1] * rolloff / ipk_gardner_rolloff[0][0];
    for (i = 1; i < IPK_GARDNER_POINTS; i++) {
        if (rolloff <= ipk_gardner_rolloff[i][0]) {
            double x0 = ipk_gardner_rolloff[i - 1][0];
            double y0 = ipk_gardner_rolloff[i - 1][1];
            double x1 = ipk_gardner_rolloff[i][0];
            double y1 = ipk_gardner_rolloff[i][1];
            return IPK_GARDNER_SLOPE * (y0 + (y1 - y0) * (rolloff - x0) / (x1 - x0));
        }
    }
    return IPK_GARDNER_SLOPE * ipk_gardner_rolloff[IPK_GARDNER_POINTS - 1][1];
}

static inline double ipk_timing_blt_default(double rolloff)
{
    return rolloff < IPK_NARROW_ROLLOFF ? IPK_BLT_T_NARROW : IPK_BLT_T_DEFAULT;
}

/* Second-order loop with damping IPK_LOOP_ZETA and detector slope kd */
static inline void ipk_loop_gains(double blt, double kd, double *kp, double *ki)
{
    double zeta = IPK_LOOP_ZETA;
    double theta = blt / (zeta + 1.0 / (4.0 * zeta));
    double denominator = (1.0 + 2.0 * zeta * theta + theta * theta) * kd;

    *kp = 4.0 * zeta * theta / denominator;
    *ki = 4.0 * theta * theta / denominator;
}

/* Gain field with the largest exponent that keeps the mantissa below 256 */
static inline uint16_t ipk_gain_field(double value)
{
    int exponent = -1;
    double mantissa;

    if (value <= 0.0)
        return 0;
    while (exponent < 32 && value * (double)(1ull << (exponent + 2)) <= 1.0)
        exponent++;
    if (exponent < 0)
        exponent = 0;
    if (exponent > 31)
        exponent = 31;
    mantissa = (double)(uint32_t)(value * (double)(1ull << (exponent + 8)) + 0.5);
    if (mantissa > 255.0 && exponent > 0) {
        exponent--;
        mantissa = (double)(uint32_t)(value * (double)(1ull << (exponent + 8)) + 0.5);
    }
    return (uint16_t)(((unsigned)exponent << IPK_GAIN_EXP_SHIFT) | (unsigned)mantissa);
}

/* TLOOP word for a timing BLT at a roll-off */
static inline uint32_t ipk_tloop_word(double blt, double rolloff)
{
    double kp;
    double ki;

    ipk_loop_gains(blt, ipk_gardner_slope(rolloff), &kp, &ki);
    return ((uint32_t)ipk_gain_field(ki) << IPK_LOOP_KI_SHIFT) | ipk_gain_field(kp);
}

/* ACQ */
#define IPK_ACQ_FLL_GAIN_SHIFT 0
#define IPK_ACQ_FLL_GAIN_MASK  0x0000FFFFu
#define IPK_ACQ_T_BOOST_SHIFT  16
#define IPK_ACQ_T_BOOST_MASK   0x00070000u
#define IPK_ACQ_C_BOOST_SHIFT  20
#define IPK_ACQ_C_BOOST_MASK   0x00700000u

/* AGC */
#define IPK_AGC_TARGET_SHIFT   0
#define IPK_AGC_TARGET_MASK    0x000000FFu
#define IPK_AGC_SHIFT_SHIFT    8
#define IPK_AGC_SHIFT_MASK     0x00000F00u

/* THRESH */
#define IPK_THRESH_SEARCH_SHIFT 0
#define IPK_THRESH_SEARCH_MASK  0x000000FFu
#define IPK_THRESH_VERIFY_SHIFT 8
#define IPK_THRESH_VERIFY_MASK  0x0000FF00u

/* STATUS */
#define IPK_STATUS_FS_STATE_MASK    0x00000003u
#define IPK_STATUS_COMMIT_PENDING   (1u << 3)
#define IPK_STATUS_RESTART_BUSY     (1u << 4)
#define IPK_STATUS_CARRIER_SHIFT    8
#define IPK_STATUS_CARRIER_MASK     0x00000300u

#define IPK_CARRIER_FREQUENCY   0u
#define IPK_CARRIER_PHASE_ACQ   1u
#define IPK_CARRIER_PHASE_TRACK 2u
#define IPK_CARRIER_HOLD        3u

#define IPK_FS_SEARCH          0u
#define IPK_FS_VERIFY          1u
#define IPK_FS_LOCK            2u

/* FREQ: signed cycles per symbol in units of 2^-24, sign-extended from bit 23 */
#define IPK_FREQ_FRAC_BITS     24
/* NOISE: unsigned, in units of A_ref^2 / 2^12 with A_ref = 512 */
#define IPK_NOISE_MASK         0x0000FFFFu
#define IPK_NOISE_FRAC_BITS    12
/* AGC_GAIN: signed log2 gain in units of 1/64, sign-extended from bit 11 */
#define IPK_AGC_GAIN_FRAC_BITS 6

/* CH_IRQ_STATUS (W1C) and CH_IRQ_ENABLE */
#define IPK_CH_IRQ_LOCK        (1u << 0)
#define IPK_CH_IRQ_LOSS        (1u << 1)
#define IPK_CH_IRQ_SLIP        (1u << 2)
#define IPK_CH_IRQ_DROP        (1u << 3)
#define IPK_CH_IRQ_SPACING     (1u << 4)

/* Fixed reset values; TLOOP, CLOOP and ACQ follow the reference model */
#define IPK_MODE_RESET         0x00003301u
#define IPK_SPS_RESET          0x10000000u
#define IPK_FRAME_RESET        0x00200100u
#define IPK_UW0_RESET          0xD4F208B8u
#define IPK_UW1_RESET          0x7A687E0Eu
#define IPK_AGC_RESET          0x00000270u
#define IPK_THRESH_RESET       0x000040A0u

/* A second restart, commit or enable rise of one channel waits this many cycles */
#define IPK_RESTART_HOLD_CYCLES 256u

#endif /* IPK_REGS_H */
