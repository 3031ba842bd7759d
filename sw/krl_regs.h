/* Krump-LOD register map */
#ifndef KRL_REGS_H
#define KRL_REGS_H

/* Offsets */
#define KRL_ID_OFFSET           0x000u
#define KRL_FEATURES_OFFSET     0x004u
#define KRL_LOD_BIAS_OFFSET     0x010u
#define KRL_LOD_MIN_OFFSET      0x014u
#define KRL_LOD_MAX_OFFSET      0x018u
#define KRL_ND_CLAMP_OFFSET     0x01Cu
#define KRL_DESC_BASE_LO_OFFSET 0x020u
#define KRL_DESC_BASE_HI_OFFSET 0x024u
#define KRL_INVALIDATE_OFFSET   0x028u
#define KRL_STATUS_OFFSET       0x030u
#define KRL_COUNT_OFFSET(k)     (0x040u + 4u * (unsigned)(k))
#define KRL_NUM_COUNTS          9u

/* Geometry-LOD gate, present when FEATURES.GATE is set */
#define KRL_GATE_ADDR_OFFSET        0x100u
#define KRL_GATE_DATA_OFFSET        0x104u
#define KRL_GROUP_BUDGET_OFFSET(g)  (0x200u + 4u * (unsigned)(g))
#define KRL_GROUP_LEVELS_OFFSET(g)  (0x300u + 4u * (unsigned)(g))
#define KRL_NUM_GROUPS              64u
#define KRL_NUM_LEVELS              16u

/* ID */
#define KRL_ID_VALUE 0x4B524C01u

/* FEATURES */
#define KRL_FEATURES_ANISO_SHIFT     0u
#define KRL_FEATURES_ANISO_MASK      0x00000001u
#define KRL_FEATURES_CURVATURE_SHIFT 1u
#define KRL_FEATURES_CURVATURE_MASK  0x00000002u
#define KRL_FEATURES_GATE_SHIFT      2u
#define KRL_FEATURES_GATE_MASK       0x00000004u

/* LOD_BIAS, LOD_MIN, LOD_MAX and ND_CLAMP hold signed 5.8 fixed point */
#define KRL_LOD_SHIFT      0u
#define KRL_LOD_MASK       0x00003FFFu
#define KRL_LOD_FRAC_BITS  8u
#define KRL_LOD_SIGN_MASK  0x00002000u

#define KRL_LOD_BIAS_RESET 0x00000000u
#define KRL_LOD_MIN_RESET  0x00002000u /* -32.0 */
#define KRL_LOD_MAX_RESET  0x00001FFFu /* 31.99609375 */
#define KRL_ND_CLAMP_RESET 0x00003600u /* -10.0 */

/* DESC_BASE_LO holds address bits 31:5, DESC_BASE_HI address bits 47:32 */
#define KRL_DESC_BASE_LO_SHIFT 5u
#define KRL_DESC_BASE_LO_MASK  0xFFFFFFE0u
#define KRL_DESC_BASE_HI_SHIFT 0u
#define KRL_DESC_BASE_HI_MASK  0x0000FFFFu
#define KRL_DESC_BASE_ALIGN    32u

/* INVALIDATE */
#define KRL_INVALIDATE_TEX_ID_SHIFT 0u
#define KRL_INVALIDATE_TEX_ID_MASK  0x0000FFFFu
#define KRL_INVALIDATE_ALL_SHIFT    31u
#define KRL_INVALIDATE_ALL_MASK     0x80000000u

/* GATE_ADDR selects the table entry that GATE_DATA writes, and each write advances the level */
#define KRL_GATE_ADDR_GROUP_SHIFT 0u
#define KRL_GATE_ADDR_GROUP_MASK  0x0000003Fu
#define KRL_GATE_ADDR_LEVEL_SHIFT 8u
#define KRL_GATE_ADDR_LEVEL_MASK  0x00000F00u
#define KRL_GATE_ADDR_RESET       0x00000000u

/* GROUP_BUDGET holds an FP32 budget, GROUP_LEVELS the level count 0 to 16 */
#define KRL_GROUP_BUDGET_RESET 0x00000000u
#define KRL_GROUP_LEVELS_MASK  0x0000001Fu
#define KRL_GROUP_LEVELS_RESET 0x00000000u

/* Query answer status */
#define KRL_QST_OK      0x0u
#define KRL_QST_ERR_NAN 0x2u
#define KRL_QST_ERR_INF 0x3u

/* Kinds counted by STATUS bit k and COUNT_k
   STATUS bits clear when written with 1, and any write to COUNT_k clears it. */
#define KRL_KIND_ERR_NAN      0u
#define KRL_KIND_ERR_INF      1u
#define KRL_KIND_ERR_ZERO_DIR 2u
#define KRL_KIND_ERR_FETCH    3u
#define KRL_KIND_ERR_DESC     4u
#define KRL_KIND_ERR_RECORD   5u
#define KRL_KIND_WORLD_DEGEN  6u
#define KRL_KIND_UV_DEGEN     7u
#define KRL_KIND_QUERY_ERR    8u

#define KRL_STATUS_BIT(k) (1u << (unsigned)(k))
#define KRL_STATUS_MASK   0x000001FFu
#define KRL_STATUS_RESET  0x00000000u
#define KRL_COUNT_RESET   0x00000000u
#define KRL_COUNT_MAX     0xFFFFFFFFu

/* Response status codes */
#define KRL_ST_OK            0x0u
#define KRL_ST_WORLD_DEGEN   0x1u
#define KRL_ST_UV_DEGEN      0x2u
#define KRL_ST_ERR_NAN       0x8u
#define KRL_ST_ERR_INF       0x9u
#define KRL_ST_ERR_ZERO_DIR  0xAu
#define KRL_ST_ERR_FETCH     0xBu
#define KRL_ST_ERR_DESC      0xCu
#define KRL_ST_ERR_RECORD    0xDu
#define KRL_ST_ERROR_MASK    0x8u

#endif /* KRL_REGS_H */
