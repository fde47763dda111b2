#ifndef HBC_REGS_H
#define HBC_REGS_H

#include <stdint.h>

/* BUILD COUNTS
 * The large build is the default. Define HBC_BUILD_SMALL for the two-port,
 * one-stack build, whose values are in the first branch. */
#ifdef HBC_BUILD_SMALL
#define HBC_NUM_PORTS       2u
#define HBC_NUM_STACKS      1u
#define HBC_PCS_PER_STACK   16u
#define HBC_QUEUE_DEPTH     8u
#define HBC_DEV_GRAN_W      5u
#define HBC_PORT_W          1u
#define HBC_PC_W            4u
#else
#define HBC_NUM_PORTS       4u
#define HBC_NUM_STACKS      2u
#define HBC_PCS_PER_STACK   32u
#define HBC_QUEUE_DEPTH     16u
#define HBC_DEV_GRAN_W      7u
#define HBC_PORT_W          2u
#define HBC_PC_W            5u
#endif

#define HBC_NUM_REGIONS     8u
#define HBC_TABLE_ENTRIES   64u
#define HBC_SLOTS_PER_STACK 128u
#define HBC_HOST_GRANULES   64u
#define HBC_DEV_GRANULES    (1u << HBC_DEV_GRAN_W)
#define HBC_DEV_LINE_W      (HBC_DEV_GRAN_W + 22u)
#define HBC_STACK_LINE_W    (HBC_PC_W + 23u)
#define HBC_BOFF_W          (HBC_DEV_LINE_W - 6u)
#define HBC_REGION_MIN_LOG2 10u

/* IDENTIFICATION */
#define HBC_ID                      0x000u
#define HBC_ID_RESET                0x48424331u

#define HBC_BUILD                   0x004u
#define HBC_BUILD_PORTS_SHIFT       0u
#define HBC_BUILD_PORTS_MASK        0x0000000Fu
#define HBC_BUILD_STACKS_SHIFT      4u
#define HBC_BUILD_STACKS_MASK       0x000000F0u
#define HBC_BUILD_PCS_SHIFT         8u
#define HBC_BUILD_PCS_MASK          0x0000FF00u
#define HBC_BUILD_QUEUE_DEPTH_SHIFT 16u
#define HBC_BUILD_QUEUE_DEPTH_MASK  0x00FF0000u
#define HBC_BUILD_RESET                                                      \
  ((HBC_NUM_PORTS << HBC_BUILD_PORTS_SHIFT) |                                \
   (HBC_NUM_STACKS << HBC_BUILD_STACKS_SHIFT) |                              \
   (HBC_PCS_PER_STACK << HBC_BUILD_PCS_SHIFT) |                              \
   (HBC_QUEUE_DEPTH << HBC_BUILD_QUEUE_DEPTH_SHIFT))

/* CONTROL */
#define HBC_CTRL                    0x010u
#define HBC_CTRL_REFRESH_EN_SHIFT   0u
#define HBC_CTRL_REFRESH_EN_MASK    0x00000001u
#define HBC_CTRL_AUTO_SHIFT         1u
#define HBC_CTRL_AUTO_MASK          0x00000002u
#define HBC_CTRL_RESET              0x00000001u

/* DRAM TIMING
 * Writes to the timing, refresh and scheduler registers are refused while
 * any PHY-ready input is high. */
#define HBC_TIM(n)                  (0x100u + 4u * (n))
#define HBC_TIM_COUNT               17u
#define HBC_TIM_RCD                 HBC_TIM(0u)
#define HBC_TIM_RP                  HBC_TIM(1u)
#define HBC_TIM_RAS                 HBC_TIM(2u)
#define HBC_TIM_RC                  HBC_TIM(3u)
#define HBC_TIM_RRD_S               HBC_TIM(4u)
#define HBC_TIM_RRD_L               HBC_TIM(5u)
#define HBC_TIM_FAW                 HBC_TIM(6u)
#define HBC_TIM_CCD_S               HBC_TIM(7u)
#define HBC_TIM_CCD_L               HBC_TIM(8u)
#define HBC_TIM_WTR_S               HBC_TIM(9u)
#define HBC_TIM_WTR_L               HBC_TIM(10u)
#define HBC_TIM_RTW                 HBC_TIM(11u)
#define HBC_TIM_WR                  HBC_TIM(12u)
#define HBC_TIM_RTP                 HBC_TIM(13u)
#define HBC_TIM_RFCPB               HBC_TIM(14u)
#define HBC_TIM_RFCAB               HBC_TIM(15u)
#define HBC_TIM_RREFD               HBC_TIM(16u)
#define HBC_TIM_VALUE_SHIFT         0u
#define HBC_TIM_VALUE_MASK          0x000000FFu
#define HBC_TIM_RFC_VALUE_MASK      0x000003FFu /* RFCPB and RFCAB */
#define HBC_TIM_RCD_RESET           6u
#define HBC_TIM_RP_RESET            6u
#define HBC_TIM_RAS_RESET           14u
#define HBC_TIM_RC_RESET            20u
#define HBC_TIM_RRD_S_RESET         2u
#define HBC_TIM_RRD_L_RESET         3u
#define HBC_TIM_FAW_RESET           8u
#define HBC_TIM_CCD_S_RESET         2u
#define HBC_TIM_CCD_L_RESET         3u
#define HBC_TIM_WTR_S_RESET         2u
#define HBC_TIM_WTR_L_RESET         4u
#define HBC_TIM_RTW_RESET           6u
#define HBC_TIM_WR_RESET            7u
#define HBC_TIM_RTP_RESET           3u
#define HBC_TIM_RFCPB_RESET         64u
#define HBC_TIM_RFCAB_RESET         140u
#define HBC_TIM_RREFD_RESET         4u
/* The schedulers use at most 63 cycles of any spacing other than tRFCpb and tRFCab, and
   WL + 2 + tWR and WL + 2 + tWTR must fit too. A larger value is used as 63. */
#define HBC_TIM_SPACING_MAX         63u
#define HBC_TIM_WR_MAX              57u /* also TIM_WTR_S and TIM_WTR_L */

/* RESET RECOVERY */
/* After a block reset no PC issues a command for this many cycles with its stack's PHY ready,
   and the tick counter is held meanwhile. Then each PC issues one PREA. */
#define HBC_RESET_RECOVERY_CYCLES   1024u

/* REFRESH AND SCHEDULER */
#define HBC_REF_TREFI               0x180u
#define HBC_REF_TREFI_SHIFT         0u
#define HBC_REF_TREFI_MASK          0x0000FFFFu
#define HBC_REF_TREFI_RESET         1560u
#define HBC_REF_TREFI_MIN           32u /* refresh pace period REF_TREFI / 32 while hot */

#define HBC_REF_LIMITS                0x184u
#define HBC_REF_LIMITS_POSTPONE_SHIFT 0u
#define HBC_REF_LIMITS_POSTPONE_MASK  0x0000000Fu
#define HBC_REF_LIMITS_PULLIN_SHIFT   8u
#define HBC_REF_LIMITS_PULLIN_MASK    0x00000F00u
#define HBC_REF_LIMITS_RESET          0x00000808u

#define HBC_SCHED_CTRL                  0x188u
#define HBC_SCHED_CTRL_WRITE_HIGH_SHIFT 0u
#define HBC_SCHED_CTRL_WRITE_HIGH_MASK  0x0000001Fu
#define HBC_SCHED_CTRL_WRITE_LOW_SHIFT  8u
#define HBC_SCHED_CTRL_WRITE_LOW_MASK   0x00001F00u
#define HBC_SCHED_CTRL_AGE_CAP_SHIFT    16u
#define HBC_SCHED_CTRL_AGE_CAP_MASK     0x03FF0000u
/* Reads 0 and ignores writes in a build without idle row close. */
#define HBC_SCHED_CTRL_IDLE_CLOSE_SHIFT 31u
#define HBC_SCHED_CTRL_IDLE_CLOSE_MASK  0x80000000u
/* An entry is aged between H + 2 and 2H + 1 cycles after enqueue, H = max(age cap / 2, 1). */
#define HBC_SCHED_AGE_HALF(cap)         (((cap) / 2u) > 0u ? ((cap) / 2u) : 1u)
#define HBC_SCHED_AGED_MIN(cap)         (HBC_SCHED_AGE_HALF(cap) + 2u)
#define HBC_SCHED_AGED_MAX(cap)         (2u * HBC_SCHED_AGE_HALF(cap) + 1u)
#define HBC_SCHED_CTRL_RESET                                                  \
  (((HBC_QUEUE_DEPTH / 2u) << HBC_SCHED_CTRL_WRITE_HIGH_SHIFT) |             \
   ((HBC_QUEUE_DEPTH / 8u) << HBC_SCHED_CTRL_WRITE_LOW_SHIFT) |              \
   (256u << HBC_SCHED_CTRL_AGE_CAP_SHIFT))

/* THERMAL AND REBALANCER */
#define HBC_THERM_CTRL                  0x200u
#define HBC_THERM_CTRL_THRESHOLD_SHIFT  0u
#define HBC_THERM_CTRL_THRESHOLD_MASK   0x000000FFu
#define HBC_THERM_CTRL_HYSTERESIS_SHIFT 8u
#define HBC_THERM_CTRL_HYSTERESIS_MASK  0x0000FF00u
#define HBC_THERM_CTRL_RESET            0x000010C0u

#define HBC_REBAL_CTRL              0x204u
#define HBC_REBAL_CTRL_STEP_SHIFT   0u
#define HBC_REBAL_CTRL_STEP_MASK    0x0000007Fu
#define HBC_REBAL_CTRL_FLOOR_SHIFT  8u
#define HBC_REBAL_CTRL_FLOOR_MASK   0x00007F00u
#define HBC_REBAL_CTRL_RESET        0x00001004u

#define HBC_REBAL_INTERVAL          0x208u
#define HBC_REBAL_INTERVAL_SHIFT    0u
#define HBC_REBAL_INTERVAL_MASK     0x00FFFFFFu
#define HBC_REBAL_INTERVAL_RESET    4096u

#define HBC_MIG_RATE                0x20Cu
#define HBC_MIG_RATE_RATE_SHIFT     0u
#define HBC_MIG_RATE_RATE_MASK      0x000003FFu
#define HBC_MIG_RATE_BURST_SHIFT    16u
#define HBC_MIG_RATE_BURST_MASK     0x000F0000u
#define HBC_MIG_RATE_RESET          0x00040019u

#define HBC_THERM_STATUS             0x210u
#define HBC_THERM_STATUS_HOT_SHIFT   0u
#define HBC_THERM_STATUS_HOT_MASK    0x00000003u
#define HBC_THERM_STATUS_CODE_SHIFT(s) (8u + 8u * (s))
#define HBC_THERM_STATUS_CODE_MASK(s)  (0xFFu << HBC_THERM_STATUS_CODE_SHIFT(s))
#define HBC_THERM_STATUS_RESET       0x00000000u

/* MIGRATION
 * MIG_CTRL and MIG_REGION writes are refused while a migration runs or in
 * automatic mode. */
#define HBC_MIG_CTRL                0x300u
#define HBC_MIG_CTRL_START_SHIFT    0u
#define HBC_MIG_CTRL_START_MASK     0x00000001u
#define HBC_MIG_CTRL_RESET          0x00000000u

#define HBC_MIG_STATUS              0x304u
#define HBC_MIG_STATUS_BUSY_SHIFT   0u
#define HBC_MIG_STATUS_BUSY_MASK    0x00000001u
#define HBC_MIG_STATUS_ERROR_SHIFT  1u
#define HBC_MIG_STATUS_ERROR_MASK   0x00000006u
#define HBC_MIG_STATUS_BUCKET_SHIFT 8u
#define HBC_MIG_STATUS_BUCKET_MASK  0x00003F00u
#define HBC_MIG_STATUS_RESET        0x00000000u
#define HBC_MIG_ERROR_NONE          0u
#define HBC_MIG_ERROR_SHARED_SLOT   1u
#define HBC_MIG_ERROR_SLOT_IN_USE   2u

#define HBC_MIG_PTR                 0x308u
#define HBC_MIG_PTR_SHIFT           0u
#define HBC_MIG_PTR_MASK            ((1u << HBC_BOFF_W) - 1u)
#define HBC_MIG_PTR_RESET           0x00000000u

#define HBC_MIG_REGION              0x30Cu
#define HBC_MIG_REGION_SHIFT        0u
#define HBC_MIG_REGION_MASK         0x00000007u
#define HBC_MIG_REGION_RESET        0x00000000u

/* ERRORS AND INTERRUPTS */
#define HBC_ERR_STATUS                0x400u
#define HBC_ERR_STATUS_ISOLATION_MASK 0x00000001u
#define HBC_ERR_STATUS_REGION_MASK    0x00000002u
#define HBC_ERR_STATUS_PROTOCOL_MASK  0x00000004u
#define HBC_ERR_STATUS_OVERFLOW_MASK  0x00000100u
#define HBC_ERR_STATUS_RESET          0x00000000u

#define HBC_ERR_INFO                0x404u
#define HBC_ERR_INFO_PORT_SHIFT     0u
#define HBC_ERR_INFO_PORT_MASK      0x00000003u
#define HBC_ERR_INFO_WRITE_SHIFT    4u
#define HBC_ERR_INFO_WRITE_MASK     0x00000010u
#define HBC_ERR_INFO_KIND_SHIFT     8u
#define HBC_ERR_INFO_KIND_MASK      0x00000300u
#define HBC_ERR_INFO_RESET          0x00000000u
#define HBC_ERR_KIND_NONE           0u
#define HBC_ERR_KIND_ISOLATION      1u
#define HBC_ERR_KIND_REGION         2u
#define HBC_ERR_KIND_PROTOCOL       3u

#define HBC_ERR_ADDR_LO             0x408u
#define HBC_ERR_ADDR_LO_RESET       0x00000000u
#define HBC_ERR_ADDR_HI             0x40Cu
#define HBC_ERR_ADDR_HI_MASK        0x00000003u
#define HBC_ERR_ADDR_HI_RESET       0x00000000u

#define HBC_INT_ENABLE              0x410u
#define HBC_INT_ENABLE_RESET        0x00000000u
#define HBC_INT_STATUS              0x414u
#define HBC_INT_STATUS_RESET        0x00000000u
#define HBC_INT_ERROR_MASK          0x00000001u /* INT_ENABLE and INT_STATUS */
#define HBC_INT_MIG_DONE_MASK       0x00000002u
#define HBC_INT_MIG_REFUSED_MASK    0x00000004u
#define HBC_INT_NOSLOT_MASK         0x00000008u

/* COUNTERS */
#define HBC_CNT_RD_LINES(p)         (0x500u + 8u * (p))
#define HBC_CNT_WR_LINES(p)         (0x504u + 8u * (p))
#define HBC_CNT_ISO_ERR             0x520u /* failed bursts and revoked lines */
#define HBC_CNT_REGION_ERR          0x524u
#define HBC_CNT_REFPB(s)            (0x528u + 8u * (s))
#define HBC_CNT_REFAB(s)            (0x52Cu + 8u * (s))
#define HBC_CNT_MIG_LINES           0x538u
#define HBC_CNT_RESET               0x00000000u

/* REGIONS
 * Region registers of an enabled region are refused, except a REGION_CFG
 * write with enable clear, which clears enable and keeps the size. That
 * write completes, like an EXTENT or OWNER write, only once every line that
 * left a host port's ingress before it has reached its PC queue, so PREADY
 * can be low for some cycles. The region can be rewritten as soon as it
 * completes. */
#define HBC_REGION_BASE(r)              (0x1000u + 0x20u * (r))
#define HBC_REGION_BASE_MASK            ((1u << HBC_DEV_LINE_W) - 1u)
#define HBC_REGION_BASE_RESET           0x00000000u

#define HBC_REGION_CFG(r)               (0x1004u + 0x20u * (r))
#define HBC_REGION_CFG_ENABLE_SHIFT     0u
#define HBC_REGION_CFG_ENABLE_MASK      0x00000001u
#define HBC_REGION_CFG_SIZE_LOG2_SHIFT  8u
#define HBC_REGION_CFG_SIZE_LOG2_MASK   0x00001F00u
#define HBC_REGION_CFG_RESET            0x00000A00u

#define HBC_REGION_STACK_BASE(r, s)     (0x1008u + 0x20u * (r) + 8u * (s))
#define HBC_REGION_STACK_BASE_MASK      ((1u << HBC_STACK_LINE_W) - 1u)
#define HBC_REGION_STACK_BASE_RESET     0x00000000u

#define HBC_REGION_SHARE(r, s)          (0x100Cu + 0x20u * (r) + 8u * (s))
#define HBC_REGION_SHARE_BUDGET_SHIFT   0u
#define HBC_REGION_SHARE_BUDGET_MASK    0x000000FFu
#define HBC_REGION_SHARE_HOME_SHIFT     8u
#define HBC_REGION_SHARE_HOME_MASK      0x00007F00u
#define HBC_REGION_SHARE_RESET          0x00000000u

/* EXTENTS AND OWNERS
 * An EXTENT or OWNER write completes only once every line that left a host
 * port's ingress before it has reached its PC queue, so PREADY can be low for
 * some cycles. Lines that leave later are checked against the new value and
 * are revoked with DECERR if their port no longer owns the granule. OWNER
 * keeps only the low HBC_PORT_W bits of the port, so in the small build a
 * write naming port 2 or 3 gives the granule to port 0 or 1. */
#define HBC_EXTENT(p, g)            (0x2000u + 0x100u * (p) + 4u * (g))
#define HBC_EXTENT_GRANULE_SHIFT    0u
#define HBC_EXTENT_GRANULE_MASK     ((1u << HBC_DEV_GRAN_W) - 1u)
#define HBC_EXTENT_VALID_SHIFT      31u
#define HBC_EXTENT_VALID_MASK       0x80000000u
#define HBC_EXTENT_RESET            0x00000000u

#define HBC_OWNER(d)                (0x3000u + 4u * (d))
#define HBC_OWNER_PORT_SHIFT        0u
#define HBC_OWNER_PORT_MASK         ((1u << HBC_PORT_W) - 1u)
#define HBC_OWNER_VALID_SHIFT       31u
#define HBC_OWNER_VALID_MASK        0x80000000u
#define HBC_OWNER_RESET             0x00000000u

/* INTERLEAVE TABLES
 * TABLE and STAGING entries share one layout. A TABLE write is refused while
 * its region is enabled. A STAGING write is refused while a migration runs or
 * in automatic mode, and checks the budget of the region in MIG_REGION. The
 * budget is checked only by the entry's own write, never again at the start
 * or the enable. */
#define HBC_TABLE(r, i)             (0x4000u + 0x100u * (r) + 4u * (i))
#define HBC_STAGING(i)              (0x4800u + 4u * (i))
#define HBC_ENTRY_SLOT_SHIFT        0u
#define HBC_ENTRY_SLOT_MASK         0x0000007Fu
#define HBC_ENTRY_STACK_SHIFT       8u
#define HBC_ENTRY_STACK_MASK        0x00000100u
#define HBC_ENTRY_RESET             0x00000000u

/* ACCESS */
static inline uint32_t hbc_read(volatile uint32_t *base, uint32_t offset)
{
  return base[offset / 4u];
}

static inline void hbc_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
  base[offset / 4u] = value;
}

static inline uint32_t hbc_entry(uint32_t stack, uint32_t slot)
{
  return ((stack << HBC_ENTRY_STACK_SHIFT) & HBC_ENTRY_STACK_MASK) |
         ((slot << HBC_ENTRY_SLOT_SHIFT) & HBC_ENTRY_SLOT_MASK);
}

#endif /* HBC_REGS_H */
