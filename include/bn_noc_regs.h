/* Bastnasite-NoC tier registers */

#ifndef BN_NOC_REGS_H
#define BN_NOC_REGS_H

/* Block size, one block per tier */
#define BN_NOC_REGS_SIZE 0x1000u
#define BN_NOC_ROUTERS_PER_TIER 16u

/* Identification */
#define BN_NOC_ID 0x000u
#define BN_NOC_ID_VALUE 0x424E4F43u

#define BN_NOC_VERSION 0x004u
#define BN_NOC_VERSION_RESET 0x00010000u
#define BN_NOC_VERSION_MAJOR_SHIFT 16u
#define BN_NOC_VERSION_MAJOR_MASK 0xFFFF0000u
#define BN_NOC_VERSION_MINOR_SHIFT 0u
#define BN_NOC_VERSION_MINOR_MASK 0x0000FFFFu

#define BN_NOC_GEOMETRY 0x008u
#define BN_NOC_GEOMETRY_MESH_X_SHIFT 0u
#define BN_NOC_GEOMETRY_MESH_X_MASK 0x00000007u
#define BN_NOC_GEOMETRY_MESH_Y_SHIFT 4u
#define BN_NOC_GEOMETRY_MESH_Y_MASK 0x00000070u
#define BN_NOC_GEOMETRY_MESH_Z_SHIFT 8u
#define BN_NOC_GEOMETRY_MESH_Z_MASK 0x00000700u
#define BN_NOC_GEOMETRY_TIER_SHIFT 16u
#define BN_NOC_GEOMETRY_TIER_MASK 0x00030000u

/* Routing and selection mode, sticky across rst_n */
#define BN_NOC_MODE 0x010u
#define BN_NOC_MODE_RESET 0x00000000u
#define BN_NOC_MODE_ROUTE_SHIFT 0u
#define BN_NOC_MODE_ROUTE_MASK 0x00000003u
#define BN_NOC_MODE_ROUTE_BALANCED 0u
#define BN_NOC_MODE_ROUTE_CONVENTIONAL 1u
#define BN_NOC_MODE_ROUTE_XYZ 2u
#define BN_NOC_MODE_SEL_SHIFT 4u
#define BN_NOC_MODE_SEL_MASK 0x00000010u
#define BN_NOC_MODE_SEL_COST 0u
#define BN_NOC_MODE_SEL_BUFFER 1u

/* Injection hold */
#define BN_NOC_HOLD 0x014u
#define BN_NOC_HOLD_RESET 0x00000000u
#define BN_NOC_HOLD_INJECT_MASK 0x00000001u

/* Cost network settings, sticky across rst_n */
#define BN_NOC_COST_CFG 0x020u
#define BN_NOC_COST_CFG_RESET 0x00011004u
#define BN_NOC_COST_CFG_DECAY_SHIFT_SHIFT 0u
#define BN_NOC_COST_CFG_DECAY_SHIFT_MASK 0x0000000Fu
#define BN_NOC_COST_CFG_CLAMP_SHIFT 8u
#define BN_NOC_COST_CFG_CLAMP_MASK 0x0000FF00u
#define BN_NOC_COST_CFG_HYST_SHIFT 16u
#define BN_NOC_COST_CFG_HYST_MASK 0x00FF0000u

/* Power thresholds in idle cycles, sticky across rst_n; 0 disables */
#define BN_NOC_GATE_THRESHOLD 0x024u
#define BN_NOC_GATE_THRESHOLD_RESET 0x00000010u
#define BN_NOC_GATE_THRESHOLD_MASK 0x0000FFFFu

#define BN_NOC_OFF_THRESHOLD 0x028u
#define BN_NOC_OFF_THRESHOLD_RESET 0x00010000u
#define BN_NOC_OFF_THRESHOLD_MASK 0x00FFFFFFu

/* Tier status */
#define BN_NOC_STATUS 0x030u
#define BN_NOC_STATUS_HELD_MASK 0x00000001u
#define BN_NOC_STATUS_IDLE_MASK 0x00000002u
#define BN_NOC_STATUS_ALL_HELD_IDLE_MASK 0x00000004u
#define BN_NOC_STATUS_RECOVER_MASK 0x00000008u
#define BN_NOC_STATUS_MODE_HOLD_MASK 0x00000010u

/* Router power states, two bits per router */
#define BN_NOC_PWR_STATE 0x034u
#define BN_NOC_PWR_STATE_SHIFT(router) (2u * (router))
#define BN_NOC_PWR_STATE_MASK(router) (0x3u << (2u * (router)))
#define BN_NOC_PWR_ACTIVE 0u
#define BN_NOC_PWR_GATED 1u
#define BN_NOC_PWR_OFF 2u
#define BN_NOC_PWR_WAKING 3u

/* Event counters; a write of any value clears */
#define BN_NOC_DECERR_COUNT 0x040u
#define BN_NOC_POISON_COUNT 0x044u
#define BN_NOC_STALE_COUNT 0x048u

/* Per-router counters; a write of any value clears */
#define BN_NOC_ROUTED_FLITS(router) (0x100u + 4u * (router))
#define BN_NOC_SLEEP_CYCLES(router) (0x180u + 4u * (router))

#endif
