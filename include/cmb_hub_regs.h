#ifndef CMB_HUB_REGS_H
#define CMB_HUB_REGS_H

/* byte offsets */
#define CMB_HUB_ID_OFFSET             0x000u
#define CMB_HUB_CTRL_OFFSET           0x004u
#define CMB_HUB_COLLECT_MASK_OFFSET   0x008u
#define CMB_HUB_COLLECT_PERIOD_OFFSET 0x00Cu
#define CMB_HUB_STATUS_OFFSET         0x010u
#define CMB_HUB_EVENT_OFFSET          0x014u
#define CMB_HUB_IRQ_EN_OFFSET         0x018u
#define CMB_HUB_FUSE_NEXT_OFFSET      0x01Cu
#define CMB_HUB_LOAD_ERR_CNT_OFFSET   0x020u
#define CMB_HUB_ERR_OFFSET            0x024u
#define CMB_HUB_LINK_OFFSET           0x028u
#define CMB_HUB_DIRTY0_OFFSET         0x040u
#define CMB_HUB_HELD0_OFFSET          0x060u
#define CMB_HUB_UNREP0_OFFSET         0x080u
#define CMB_HUB_STORE0_OFFSET         0x400u

/* sizes */
#define CMB_HUB_ENG_COUNT_MAX    8u
#define CMB_HUB_CHILD_COUNT_MAX  4u
#define CMB_HUB_MACRO_COUNT      24u
#define CMB_HUB_PORT_COUNT(neng, nchild) (2u * (neng) + (nchild))
#define CMB_HUB_WORD_COUNT(neng)         (CMB_HUB_MACRO_COUNT * (neng))

/* per-engine registers and the store window */
#define CMB_HUB_STORE_STRIDE         0x080u
#define CMB_HUB_DIRTY_OFFSET(e)      (CMB_HUB_DIRTY0_OFFSET + 4u * (e))
#define CMB_HUB_HELD_OFFSET(e)       (CMB_HUB_HELD0_OFFSET + 4u * (e))
#define CMB_HUB_UNREP_OFFSET(e)      (CMB_HUB_UNREP0_OFFSET + 4u * (e))
#define CMB_HUB_STORE_OFFSET(e, m)   (CMB_HUB_STORE0_OFFSET + CMB_HUB_STORE_STRIDE * (e) + 4u * (m))

/* pass-through to offset a of engine e's memory BIST, see cmb_regs.h */
#define CMB_HUB_ENGINE_STRIDE        0x1000u
#define CMB_HUB_ENGINE_ADDR_MASK     0x0FFFu
#define CMB_HUB_ENGINE_OFFSET(e, a)  (CMB_HUB_ENGINE_STRIDE * ((e) + 1u) + ((a) & CMB_HUB_ENGINE_ADDR_MASK))

/* reset and fixed values */
#define CMB_HUB_ID_VALUE               0x48554201u
#define CMB_HUB_IDCODE_DEFAULT         0x1CB20001u
#define CMB_HUB_COLLECT_MASK_RESET(neng) ((1u << (neng)) - 1u)
#define CMB_HUB_COLLECT_PERIOD_RESET   0u
#define CMB_HUB_IRQ_EN_RESET           0u

/* CTRL, one bit a write */
#define CMB_HUB_CTRL_COLLECT_SHIFT 0u
#define CMB_HUB_CTRL_COLLECT_MASK  0x00000001u
#define CMB_HUB_CTRL_PROGRAM_SHIFT 1u
#define CMB_HUB_CTRL_PROGRAM_MASK  0x00000002u
#define CMB_HUB_CTRL_RELOAD_SHIFT  2u
#define CMB_HUB_CTRL_RELOAD_MASK   0x00000004u
#define CMB_HUB_CTRL_ABORT_SHIFT   3u
#define CMB_HUB_CTRL_ABORT_MASK    0x00000008u

/* COLLECT_MASK, COLLECT_PERIOD */
#define CMB_HUB_COLLECT_MASK_SHIFT   0u
#define CMB_HUB_COLLECT_MASK_MASK    0x000000FFu
#define CMB_HUB_COLLECT_ENG(e)       (1u << (e))
#define CMB_HUB_COLLECT_PERIOD_SHIFT 0u
#define CMB_HUB_COLLECT_PERIOD_MASK  0x00FFFFFFu

/* STATUS */
#define CMB_HUB_STATUS_READY_SHIFT    0u
#define CMB_HUB_STATUS_READY_MASK     0x00000001u
#define CMB_HUB_STATUS_BUSY_SHIFT     1u
#define CMB_HUB_STATUS_BUSY_MASK      0x00000002u
#define CMB_HUB_STATUS_CMD_SHIFT      2u
#define CMB_HUB_STATUS_CMD_MASK       0x0000000Cu
#define CMB_HUB_STATUS_LOADING_SHIFT  4u
#define CMB_HUB_STATUS_LOADING_MASK   0x00000010u
#define CMB_HUB_STATUS_PERIODIC_SHIFT 5u
#define CMB_HUB_STATUS_PERIODIC_MASK  0x00000020u
#define CMB_HUB_STATUS_HUB_ERR_SHIFT  6u
#define CMB_HUB_STATUS_HUB_ERR_MASK   0x00000040u

/* STATUS.CMD */
#define CMB_HUB_CMD_NONE    0u
#define CMB_HUB_CMD_COLLECT 1u
#define CMB_HUB_CMD_PROGRAM 2u
#define CMB_HUB_CMD_RELOAD  3u

/* EVENT and IRQ_EN */
#define CMB_HUB_EVENT_LOAD_DONE_SHIFT    0u
#define CMB_HUB_EVENT_LOAD_DONE_MASK     0x00000001u
#define CMB_HUB_EVENT_LOAD_ERR_SHIFT     1u
#define CMB_HUB_EVENT_LOAD_ERR_MASK      0x00000002u
#define CMB_HUB_EVENT_COLLECT_DONE_SHIFT 2u
#define CMB_HUB_EVENT_COLLECT_DONE_MASK  0x00000004u
#define CMB_HUB_EVENT_COLLECT_ERR_SHIFT  3u
#define CMB_HUB_EVENT_COLLECT_ERR_MASK   0x00000008u
#define CMB_HUB_EVENT_CHANGED_SHIFT      4u
#define CMB_HUB_EVENT_CHANGED_MASK       0x00000010u
#define CMB_HUB_EVENT_PROG_DONE_SHIFT    5u
#define CMB_HUB_EVENT_PROG_DONE_MASK     0x00000020u
#define CMB_HUB_EVENT_PROG_FAIL_SHIFT    6u
#define CMB_HUB_EVENT_PROG_FAIL_MASK     0x00000040u
#define CMB_HUB_EVENT_FUSE_FULL_SHIFT    7u
#define CMB_HUB_EVENT_FUSE_FULL_MASK     0x00000080u
#define CMB_HUB_EVENT_PARITY_ERR_SHIFT   8u
#define CMB_HUB_EVENT_PARITY_ERR_MASK    0x00000100u
#define CMB_HUB_EVENT_CMD_REJECT_SHIFT   9u
#define CMB_HUB_EVENT_CMD_REJECT_MASK    0x00000200u
#define CMB_HUB_EVENT_LINK_REFUSED_SHIFT 10u
#define CMB_HUB_EVENT_LINK_REFUSED_MASK  0x00000400u
#define CMB_HUB_EVENT_LINK_LOST_SHIFT    11u
#define CMB_HUB_EVENT_LINK_LOST_MASK     0x00000800u
#define CMB_HUB_EVENT_ALL_MASK           0x00000FFFu

/* FUSE_NEXT, LOAD_ERR_CNT */
#define CMB_HUB_FUSE_NEXT_SHIFT    0u
#define CMB_HUB_FUSE_NEXT_MASK     0x000001FFu
#define CMB_HUB_LOAD_ERR_CNT_SHIFT 0u
#define CMB_HUB_LOAD_ERR_CNT_MASK  0x000000FFu

/* ERR */
#define CMB_HUB_ERR_HUB_ERR_SHIFT 0u
#define CMB_HUB_ERR_HUB_ERR_MASK  0x00000001u

/* LINK: port e is the memory BIST TAP of engine e, neng + e its logic BIST TAP,
   2 * neng + c the host TAP of child hub c */
#define CMB_HUB_LINK_SHIFT                0u
#define CMB_HUB_LINK_MASK                 0x000FFFFFu
#define CMB_HUB_PORT_MBIST(e)             (e)
#define CMB_HUB_PORT_LBIST(neng, e)       ((neng) + (e))
#define CMB_HUB_PORT_CHILD(neng, c)       (2u * (neng) + (c))
#define CMB_HUB_LINK_PORT(p)              (1u << (p))

/* DIRTYe, HELDe, UNREPe: one bit per macro */
#define CMB_HUB_MACRO_BITS_SHIFT 0u
#define CMB_HUB_MACRO_BITS_MASK  0x00FFFFFFu
#define CMB_HUB_MACRO_BIT(m)     (1u << (m))

/* STORE words and the repair word of a record have the REPAIR layout of cmb_regs.h */

/* fuse record header, word 2k of pair k */
#define CMB_HUB_RECORD_WORDS        2u
#define CMB_HUB_HDR_MARKER_SHIFT    30u
#define CMB_HUB_HDR_MARKER_MASK     0xC0000000u
#define CMB_HUB_HDR_VOID_SHIFT      29u
#define CMB_HUB_HDR_VOID_MASK       0x20000000u
#define CMB_HUB_HDR_RSVD_SHIFT      16u
#define CMB_HUB_HDR_RSVD_MASK       0x1FFF0000u
#define CMB_HUB_HDR_ENGINE_SHIFT    13u
#define CMB_HUB_HDR_ENGINE_MASK     0x0000E000u
#define CMB_HUB_HDR_MACRO_SHIFT     8u
#define CMB_HUB_HDR_MACRO_MASK      0x00001F00u
#define CMB_HUB_HDR_CRC_SHIFT       0u
#define CMB_HUB_HDR_CRC_MASK        0x000000FFu

#define CMB_HUB_HDR_MARKER_VALID    0x3u
#define CMB_HUB_HDR_MARKER_WORD     0xC0000000u
#define CMB_HUB_HDR_VOID_WORD       0x20000000u

/* crc-8 over header bits 31:8 with MARKER and VOID as zero, then the repair word,
   msb first, no reflection and no final inversion */
#define CMB_HUB_CRC_POLY            0x07u
#define CMB_HUB_CRC_INIT            0xFFu
#define CMB_HUB_CRC_BITS            56u

#endif
