/* ============================================================================
 * sbg_regs.h : Shannonbridge-GC registers and memory formats
 * ============================================================================
 */

#ifndef SBG_REGS_H
#define SBG_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register pages
 * ----------------------------------------------------------------------------
 */

/* The port takes 14 address bits. Page s (0 or 1) holds the registers of job
 * slot s at the offsets below, with ID and INSTANCE in both. Page 2 is the
 * management page. Page 3 answers SLVERR. */
#define SBG_PAGE_SHIFT           12u
#define SBG_PAGE_BYTES           0x1000u
#define SBG_NUM_SLOTS            2u
#define SBG_PAGE_SLOT(s)         ((uint32_t)(s) << SBG_PAGE_SHIFT)
#define SBG_PAGE_MGMT            (2u << SBG_PAGE_SHIFT)

/* ----------------------------------------------------------------------------
 * Register offsets within a slot's page
 * ----------------------------------------------------------------------------
 */

#define SBG_REG_ID               0x000u
#define SBG_REG_INSTANCE         0x004u
#define SBG_REG_STATUS           0x008u
#define SBG_REG_CTRL             0x00Cu
#define SBG_REG_JOB_BASE_LO      0x010u
#define SBG_REG_JOB_BASE_HI      0x014u
#define SBG_REG_JOB_SIZE         0x018u
/* After a reset, write JOB_CONS and then JOB_PROD, both with the next job's
 * sequence index, before the doorbell. A JOB_CONS write starts no fetch. */
#define SBG_REG_JOB_PROD         0x01Cu
#define SBG_REG_JOB_CONS         0x020u
#define SBG_REG_CPL_BASE_LO      0x024u
#define SBG_REG_CPL_BASE_HI      0x028u
#define SBG_REG_CPL_SIZE         0x02Cu
#define SBG_REG_CPL_PROD         0x030u
#define SBG_REG_CPL_CONS         0x034u
#define SBG_REG_SATB_BASE_LO     0x040u
#define SBG_REG_SATB_BASE_HI     0x044u
#define SBG_REG_SATB_SIZE        0x048u
#define SBG_REG_SATB_PROD        0x04Cu
#define SBG_REG_SATB_CONS        0x050u
#define SBG_REG_SATB_CTRL        0x054u
#define SBG_REG_SATB_WIN_LO      0x058u
#define SBG_REG_SATB_WIN_HI      0x05Cu
#define SBG_REG_SATB_WINSZ_LO    0x060u
#define SBG_REG_SATB_WINSZ_HI    0x064u
#define SBG_REG_IRQ_STATUS       0x070u
#define SBG_REG_IRQ_ENABLE       0x074u
#define SBG_REG_CNT_OBJECTS      0x080u
#define SBG_REG_CNT_BYTES_LO     0x084u
#define SBG_REG_CNT_BYTES_HI     0x088u
#define SBG_REG_CNT_SPILLS       0x08Cu
#define SBG_REG_CNT_BAD_REFS     0x090u
#define SBG_REG_FAULT_LO         0x094u
#define SBG_REG_FAULT_HI         0x098u
#define SBG_REG_LAST_STATUS      0x09Cu
#define SBG_REG_DISC_BASE_LO     0x0A0u
#define SBG_REG_DISC_BASE_HI     0x0A4u
#define SBG_REG_DISC_SIZE        0x0A8u
#define SBG_REG_SOFT_CLOCK_LO    0x0B0u
#define SBG_REG_SOFT_CLOCK_HI    0x0B4u

#define SBG_BLOCK_ID             0x5B6C0300u

/* ----------------------------------------------------------------------------
 * Management page
 * ----------------------------------------------------------------------------
 */

/* ID and INSTANCE, then the memory window of slot s at 0x010 + 16 s. A window
 * is [base, limit) in 4 KiB pages, empty when the limit is at or below the
 * base, and both are zero after reset. Every range of a slot's job must lie
 * in its window or the job ends with SBG_STATUS_WINDOW. */
#define SBG_MGMT_ID              0x000u
#define SBG_MGMT_INSTANCE        0x004u
#define SBG_MGMT_WIN_STRIDE      0x010u
#define SBG_MGMT_WIN_BASE_LO(s)  (0x010u + SBG_MGMT_WIN_STRIDE * (uint32_t)(s))
#define SBG_MGMT_WIN_BASE_HI(s)  (0x014u + SBG_MGMT_WIN_STRIDE * (uint32_t)(s))
#define SBG_MGMT_WIN_LIMIT_LO(s) (0x018u + SBG_MGMT_WIN_STRIDE * (uint32_t)(s))
#define SBG_MGMT_WIN_LIMIT_HI(s) (0x01Cu + SBG_MGMT_WIN_STRIDE * (uint32_t)(s))

/* low words hold address bits 31:12, high words bits 47:32 in 15:0 */
#define SBG_WIN_LO_MASK          0xFFFFF000u
#define SBG_WIN_ALIGN            0x1000u

/* ----------------------------------------------------------------------------
 * Register fields
 * ----------------------------------------------------------------------------
 */

/* INSTANCE */
#define SBG_INSTANCE_ID_MASK          0x00000003u

/* STATUS */
#define SBG_STATUS_ACTIVE             (1u << 0)
#define SBG_STATUS_ABORTING           (1u << 1)
#define SBG_STATUS_EGRESS_UP          (1u << 2)
#define SBG_STATUS_INGRESS_UP         (1u << 3)
#define SBG_STATUS_CPL_PENDING        (1u << 4)
#define SBG_STATUS_TAG_SHIFT          8u
#define SBG_STATUS_TAG_MASK           0x0000FF00u

/* CTRL */
#define SBG_CTRL_ABORT                (1u << 0)

/* ring bases: low words hold address bits 31 down to the alignment. The ring
 * bases and sizes, the SATB ring and the SATB window take writes only while
 * the slot has no job from its fetch to its completion. */
#define SBG_JOB_BASE_LO_MASK          0xFFFFFFC0u
#define SBG_CPL_BASE_LO_MASK          0xFFFFFFE0u
#define SBG_SATB_BASE_LO_MASK         0xFFFFFFF0u
#define SBG_SATB_WIN_LO_MASK          0xFFFFFFF0u
#define SBG_SATB_WINSZ_LO_MASK        0xFFFFFFF0u
#define SBG_BASE_HI_MASK              0x0000FFFFu

/* JOB_SIZE, CPL_SIZE, SATB_SIZE: log2 of the slot count */
#define SBG_RING_SIZE_MASK            0x0000000Fu

/* DISC_BASE_LO holds address bits 31:6, DISC_SIZE the length of each list
 * in 64-byte blocks. Like the ring bases, the discovery registers and the
 * soft clock take writes only while the slot has no job. */
#define SBG_DISC_BASE_LO_MASK         0xFFFFFFC0u
#define SBG_DISC_SIZE_MASK            0x0000FFFFu

/* SATB_CTRL */
#define SBG_SATB_CTRL_CLOSED          (1u << 0)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define SBG_IRQ_COMPLETION            (1u << 0)

/* LAST_STATUS, which also holds the outcome when the record's own write
 * failed and the record in memory is not to be trusted */
#define SBG_LAST_STATUS_CODE_MASK     0x000000FFu
#define SBG_LAST_STATUS_BITMAP_VALID  (1u << 8)

/* ----------------------------------------------------------------------------
 * Status codes
 * ----------------------------------------------------------------------------
 */

#define SBG_STATUS_OK                 0x00u
#define SBG_STATUS_BAD_DESC           0x01u
#define SBG_STATUS_DESC_FAULT         0x02u
#define SBG_STATUS_AXI_ERROR          0x03u
#define SBG_STATUS_POISON             0x04u
#define SBG_STATUS_RANGE_FAULT        0x05u
#define SBG_STATUS_SPILL_FULL         0x06u
#define SBG_STATUS_BAD_SATB           0x07u
#define SBG_STATUS_HOST_ABORT         0x08u
#define SBG_STATUS_REMOTE_ABORT       0x09u
#define SBG_STATUS_LINK_DOWN          0x0Au
/* A range of the job lies outside the slot's window. When the completion
 * ring is the one outside, no record is written, CPL_PROD stays, and the
 * status is left in LAST_STATUS with IRQ_STATUS bit 0 set. */
#define SBG_STATUS_WINDOW             0x0Bu

/* ----------------------------------------------------------------------------
 * Job descriptor (64 bytes, little-endian words)
 * ----------------------------------------------------------------------------
 */

#define SBG_DESC_BYTES                64u
#define SBG_DESC_ADDR_MASK            0x0000FFFFFFFFFFFFull
#define SBG_DESC_COMPRESSED           (1ull << 48)
#define SBG_DESC_DISCOVER             (1ull << 49)
#define SBG_DESC_COUNT_SHIFT          48u
#define SBG_DESC_OFFSET_MASK          0x000001FFFFFFFFFFull
#define SBG_HEAP_LIMIT_MAX            (1ull << 40)

struct sbg_desc {
  uint64_t heap_va_base;   /* word 0: heap host-virtual base */
  uint64_t heap_pa_base;   /* word 1: device base [47:0], compressed [48], discover [49] */
  uint64_t heap_limit;     /* word 2: heap size in bytes [40:0] */
  uint64_t tams;           /* word 3: TAMS as a heap offset [40:0] */
  uint64_t bitmap_base;    /* word 4: bitmap device base [47:0] */
  uint64_t live_base;      /* word 5: live-byte table device base [47:0] */
  uint64_t spill;          /* word 6: base [47:0], size in 64-byte blocks [63:48] */
  uint64_t roots;          /* word 7: base [47:0], root count [63:48] */
};

/* ----------------------------------------------------------------------------
 * Type descriptor word 0: reference type, in a discovering job only
 * ----------------------------------------------------------------------------
 */

#define SBG_TYPE_REF_SHIFT            32u
#define SBG_TYPE_REF_MASK             0x0000000300000000ull
#define SBG_TYPE_REF_NONE             0u
#define SBG_TYPE_REF_SOFT             1u
#define SBG_TYPE_REF_WEAK             2u
#define SBG_TYPE_REFERENT_SHIFT       34u
#define SBG_TYPE_REFERENT_MASK        0x0000007C00000000ull

/* ----------------------------------------------------------------------------
 * Discovery area: a header block, then the soft list, then the weak list,
 * each DISC_SIZE blocks of eight entries. An entry is the host-virtual
 * address of a listed reference object.
 * ----------------------------------------------------------------------------
 */

#define SBG_DISC_BLOCK_BYTES          64u
#define SBG_DISC_ENTRY_BYTES          8u
#define SBG_DISC_ENTRIES_PER_BLOCK    8u
#define SBG_DISC_SOFT_LIST(base, size) ((base) + SBG_DISC_BLOCK_BYTES)
#define SBG_DISC_WEAK_LIST(base, size) \
  ((base) + SBG_DISC_BLOCK_BYTES + SBG_DISC_BLOCK_BYTES * (uint64_t)(size))
#define SBG_DISC_AREA_BYTES(size) \
  (SBG_DISC_BLOCK_BYTES * (1u + 2u * (uint64_t)(size)))

struct sbg_disc_header {
  uint64_t soft_entries;   /* entries written to the soft list */
  uint64_t weak_entries;   /* entries written to the weak list */
  uint64_t soft_overflows; /* soft candidates traced because the list was full */
  uint64_t weak_overflows; /* weak candidates traced because the list was full */
  uint64_t tag;            /* job tag [7:0] */
  uint64_t reserved[3];    /* zero */
};

/* ----------------------------------------------------------------------------
 * SATB ring entry (16 bytes)
 * ----------------------------------------------------------------------------
 */

#define SBG_SATB_ENTRY_BYTES          16u

struct sbg_satb_entry {
  uint64_t buffer;         /* device address of the buffer [47:0] */
  uint64_t count;          /* reference count [31:0] */
};

/* ----------------------------------------------------------------------------
 * Completion record (32 bytes)
 * ----------------------------------------------------------------------------
 */

#define SBG_CPL_BYTES                 32u
#define SBG_CPL_STATUS_MASK           0x00000000000000FFull
#define SBG_CPL_BITMAP_VALID          (1ull << 8)
#define SBG_CPL_TAG_SHIFT             16u
#define SBG_CPL_TAG_MASK              0x0000000000FF0000ull
#define SBG_CPL_BAD_REFS_SHIFT        32u
#define SBG_CPL_OBJECTS_MASK          0x00000000FFFFFFFFull
#define SBG_CPL_SPILLS_SHIFT          32u

struct sbg_cpl {
  uint64_t status;         /* status [7:0], bitmap valid [8], tag [23:16], bad refs [63:32] */
  uint64_t counts;         /* objects [31:0], spill blocks [63:32] */
  uint64_t bytes;          /* bytes marked */
  uint64_t fault_addr;     /* fault address */
};

#endif /* SBG_REGS_H */
