#ifndef WG_REGS_H
#define WG_REGS_H

/* Byte addresses on the AXI4-Lite slave, 32-bit registers. */

/* IDENTIFICATION AND BUILD */
#define WG_REG_ID                   0x0000u
#define WG_REG_VERSION              0x0004u
#define WG_REG_BUILD                0x0008u
#define WG_REG_PORTS                0x000Cu
#define WG_REG_HASH_SIZE            0x0010u
#define WG_REG_TRIE_SIZE            0x0014u
#define WG_REG_POOLS                0x0018u
#define WG_REG_DELAY_ETH            0x001Cu
#define WG_REG_DELAY_CAN            0x0020u
#define WG_REG_CAL_POS              0x0024u
#define WG_REG_STREAM_SIZE          0x0028u
#define WG_REG_GATE_SIZE            0x002Cu

#define WG_ID_VALUE                 0x57474143u
#define WG_VERSION_VALUE            0x00010000u

#define WG_BUILD_BUILD_SHIFT        0u
#define WG_BUILD_BUILD_MASK         0x00000003u
#define WG_BUILD_SLOTS_SHIFT        8u
#define WG_BUILD_SLOTS_MASK         0x0000FF00u
#define WG_BUILD_LANES_SHIFT        16u
#define WG_BUILD_LANES_MASK         0x00FF0000u
#define WG_BUILD_ROWS_SHIFT         24u
#define WG_BUILD_ROWS_MASK          0xFF000000u
#define WG_BUILD_LARGE              0u
#define WG_BUILD_SMALL              1u
#define WG_BUILD_FORMAL             2u

#define WG_PORTS_ETH_1G_SHIFT       0u
#define WG_PORTS_ETH_1G_MASK        0x000000FFu
#define WG_PORTS_ETH_25G_SHIFT      8u
#define WG_PORTS_ETH_25G_MASK       0x0000FF00u
#define WG_PORTS_CAN_SHIFT          16u
#define WG_PORTS_CAN_MASK           0x00FF0000u
#define WG_PORTS_ALL_SHIFT          24u
#define WG_PORTS_ALL_MASK           0xFF000000u

#define WG_HASH_SIZE_LABEL_SHIFT    0u
#define WG_HASH_SIZE_LABEL_MASK     0x0000FFFFu
#define WG_HASH_SIZE_CANRT_SHIFT    16u
#define WG_HASH_SIZE_CANRT_MASK     0xFFFF0000u

#define WG_TRIE_SIZE_NODES_SHIFT    0u
#define WG_TRIE_SIZE_NODES_MASK     0x0000FFFFu
#define WG_TRIE_SIZE_ENTRIES_SHIFT  16u
#define WG_TRIE_SIZE_ENTRIES_MASK   0xFFFF0000u

#define WG_POOLS_RESULTS_SHIFT      0u
#define WG_POOLS_RESULTS_MASK       0x0000FFFFu
#define WG_POOLS_POLICERS_SHIFT     16u
#define WG_POOLS_POLICERS_MASK      0xFFFF0000u

#define WG_DELAY_ETH_1G_SHIFT       0u
#define WG_DELAY_ETH_1G_MASK        0x0000FFFFu
#define WG_DELAY_ETH_25G_SHIFT      16u
#define WG_DELAY_ETH_25G_MASK       0xFFFF0000u
#define WG_DELAY_CAN_SHIFT          0u
#define WG_DELAY_CAN_MASK           0x0000FFFFu

#define WG_CAL_POS_PHASE_SHIFT      0u
#define WG_CAL_POS_PHASE_MASK       0x0000000Fu
#define WG_CAL_POS_SLOT_SHIFT       4u
#define WG_CAL_POS_SLOT_MASK        0x000000F0u
#define WG_CAL_POS_CAN_SHIFT        8u
#define WG_CAL_POS_CAN_MASK         0x00001F00u

#define WG_STREAM_SIZE_BUCKETS_SHIFT 0u
#define WG_STREAM_SIZE_BUCKETS_MASK 0x0000FFFFu
#define WG_STREAM_SIZE_FILTERS_SHIFT 16u
#define WG_STREAM_SIZE_FILTERS_MASK 0xFFFF0000u

#define WG_GATE_SIZE_GATES_SHIFT    0u
#define WG_GATE_SIZE_GATES_MASK     0x000000FFu
#define WG_GATE_SIZE_LIST_SHIFT     8u
#define WG_GATE_SIZE_LIST_MASK      0x0000FF00u
#define WG_GATE_SIZE_METERS_SHIFT   16u
#define WG_GATE_SIZE_METERS_MASK    0xFFFF0000u

/* CONTROL AND STATUS */
#define WG_REG_CTRL                 0x0040u
#define WG_REG_STATUS               0x0044u
#define WG_REG_MAX_FRAME            0x0050u
#define WG_REG_HDR_TIMEOUT          0x0054u

#define WG_CTRL_SCRUB_EN            0x00000001u

#define WG_STATUS_INIT_DONE         0x00000001u
#define WG_STATUS_EPOCH             0x00000002u
#define WG_STATUS_CMD_BUSY          0x00000004u
#define WG_STATUS_TEST_BUSY         0x00000008u
#define WG_STATUS_LOG_RUN           0x00000010u
#define WG_STATUS_LOCKED            0x00000020u

#define WG_ROUTER_MAC_HI_MASK       0x0000FFFFu
#define WG_MAX_FRAME_MASK           0x0000FFFFu
#define WG_MAX_FRAME_RESET          1522u
#define WG_HDR_TIMEOUT_RESET        65536u

/* EPOCH CONTROL */
#define WG_REG_ACT_TIME_LO          0x0100u
#define WG_REG_ACT_TIME_HI          0x0104u
#define WG_REG_EPOCH_CMD            0x0108u
#define WG_REG_EPOCH_STATE          0x010Cu
#define WG_REG_EPOCH_RESULT         0x0110u
#define WG_REG_FLIP_TIME_LO         0x0114u
#define WG_REG_FLIP_TIME_HI         0x0118u
#define WG_REG_EXP_CRC(k)           (0x0140u + 4u * (unsigned)(k))
#define WG_REG_WALK_CRC(k)          (0x0180u + 4u * (unsigned)(k))
#define WG_NUM_CRC                  13u
#define WG_CRC_GLOBALS              8u

#define WG_EPOCH_CMD_ARM            1u
#define WG_EPOCH_CMD_DISARM         2u
#define WG_EPOCH_CMD_SYNC           3u

#define WG_EPOCH_STATE_STATE_SHIFT  0u
#define WG_EPOCH_STATE_STATE_MASK   0x00000007u
#define WG_EPOCH_STATE_EPOCH        0x00000010u
#define WG_EPOCH_IDLE               0u
#define WG_EPOCH_HELD               1u
#define WG_EPOCH_WALK               2u
#define WG_EPOCH_ARMED              3u
#define WG_EPOCH_DRAIN              4u
#define WG_EPOCH_SYNC               5u

#define WG_EPOCH_RESULT_OUTCOME_SHIFT  0u
#define WG_EPOCH_RESULT_OUTCOME_MASK   0x00000007u
#define WG_EPOCH_RESULT_REASON_SHIFT   4u
#define WG_EPOCH_RESULT_REASON_MASK    0x00000070u
#define WG_EPOCH_RESULT_MISMATCH_SHIFT 16u
#define WG_EPOCH_RESULT_MISMATCH_MASK  0x1FFF0000u
#define WG_OUTCOME_NONE             0u
#define WG_OUTCOME_ACTIVATED        1u
#define WG_OUTCOME_REJECTED         2u
#define WG_OUTCOME_DISARMED         3u
#define WG_OUTCOME_SYNCED           4u
#define WG_REJECT_NONE              0u
#define WG_REJECT_LATE              1u
#define WG_REJECT_CHECKSUM          2u
#define WG_REJECT_UE                3u

#define WG_DRAIN_CYCLES             53u

/* TIMEBASE */
#define WG_REG_TIME_LO              0x0200u
#define WG_REG_TIME_HI              0x0204u
#define WG_REG_INCR_LO              0x0208u
#define WG_REG_INCR_HI              0x020Cu
#define WG_REG_ADJUST               0x0210u
#define WG_REG_STEP_LO              0x0218u
#define WG_REG_STEP_HI              0x021Cu
#define WG_REG_TIMER_CMP_LO         0x0220u
#define WG_REG_TIMER_CMP_HI         0x0224u

#define WG_INCR_LO_RESET            0x80000000u
#define WG_INCR_HI_RESET            0x00000002u

/* PER-EPOCH GLOBALS, SHADOW BANK */
#define WG_REG_DEFAULT_ACTION       0x0300u
#define WG_REG_DEFAULT_ROUTE_EGRESS 0x0304u
#define WG_REG_DEFAULT_ROUTE_INFO   0x0308u
#define WG_REG_SAFE_ACTION          0x030Cu
#define WG_REG_SAFE_ROUTE_EGRESS    0x0310u
#define WG_REG_SAFE_ROUTE_INFO      0x0314u
#define WG_REG_ROUTER_MAC_LO        0x0318u
#define WG_REG_ROUTER_MAC_HI        0x031Cu
#define WG_REG_STREAM_METHOD        0x0320u

#define WG_ROUTE_INFO_TUNNEL_SHIFT  0u
#define WG_ROUTE_INFO_TUNNEL_MASK   0x000000FFu
#define WG_ROUTE_INFO_QUEUE_SHIFT   8u
#define WG_ROUTE_INFO_QUEUE_MASK    0x00000700u

/* STREAM_METHOD, two bits for Ethernet port p */
#define WG_STREAM_METHOD_SHIFT(p)   (2u * (unsigned)(p))
#define WG_STREAM_METHOD_MASK(p)    (3u << WG_STREAM_METHOD_SHIFT(p))
#define WG_METHOD_NONE              0u
#define WG_METHOD_NULL              1u
#define WG_METHOD_SOURCE            2u
#define WG_METHOD_OFF               3u

/* Action word, action_t */
#define WG_ACTION_PERMIT            0x80000000u
#define WG_ACTION_LOG               0x40000000u
#define WG_ACTION_MIRROR            0x20000000u
#define WG_ACTION_POLICE            0x10000000u
#define WG_ACTION_POLICER_SHIFT     20u
#define WG_ACTION_POLICER_MASK      0x0FF00000u
#define WG_ACTION_QUEUE_SHIFT       17u
#define WG_ACTION_QUEUE_MASK        0x000E0000u
#define WG_ACTION_REMARK_EN         0x00010000u
#define WG_ACTION_REMARK_DSCP_SHIFT 10u
#define WG_ACTION_REMARK_DSCP_MASK  0x0000FC00u
#define WG_ACTION_TUNNEL_SHIFT      2u
#define WG_ACTION_TUNNEL_MASK       0x000003FCu

/* TABLE COMMANDS */
#define WG_REG_CMD_TABLE            0x0400u
#define WG_REG_CMD_OP               0x0404u
#define WG_REG_CMD_TARGET           0x0408u
#define WG_REG_CMD_VIEW             0x040Cu
#define WG_REG_CMD_INDEX            0x0410u
#define WG_REG_CMD_COUNT            0x0414u
#define WG_REG_CMD_GO               0x0418u
#define WG_REG_CMD_STATUS           0x041Cu
#define WG_REG_CMD_DATA(k)          (0x0440u + 4u * (unsigned)(k))
#define WG_REG_CMD_RSP(k)           (0x0480u + 4u * (unsigned)(k))
#define WG_CMD_WORDS                10u

#define WG_CMD_STATUS_BUSY          0x00000001u
#define WG_CMD_STATUS_DONE          0x00000002u
#define WG_CMD_STATUS_STATUS_SHIFT  4u
#define WG_CMD_STATUS_STATUS_MASK   0x00000070u

#define WG_TABLE_ACL                0u
#define WG_TABLE_MAC_VLAN           1u
#define WG_TABLE_IPV4               2u
#define WG_TABLE_IPV6               3u
#define WG_TABLE_FDB                4u
#define WG_TABLE_CAN_ROUTE          5u
#define WG_TABLE_TRIE               6u
#define WG_TABLE_POLICER            7u
#define WG_TABLE_COUNTER            8u
#define WG_TABLE_STREAM_ID          9u
#define WG_TABLE_FILTER             10u
#define WG_TABLE_GATE               11u
#define WG_TABLE_METER              12u
#define WG_NUM_TABLES               13u

#define WG_TARGET_ACL_ROW           0u
#define WG_TARGET_ACL_ACTION        1u
#define WG_TARGET_TRIE_NODE         0u
#define WG_TARGET_TRIE_ENTRY        1u
#define WG_TARGET_TRIE_RESULT       2u
#define WG_TARGET_TRIE_ROOT         3u
#define WG_TARGET_POLICER_CONFIG    0u
#define WG_TARGET_POLICER_STATE     1u
#define WG_TARGET_FILTER_CONFIG     0u
#define WG_TARGET_FILTER_COUNTS     1u
#define WG_TARGET_FILTER_SDU_COUNTS 2u
#define WG_TARGET_GATE_CONFIG       0u
#define WG_TARGET_GATE_ENTRY        1u
#define WG_TARGET_METER_CONFIG      0u
#define WG_TARGET_METER_STATE       1u

#define WG_OP_NOP                   0u
#define WG_OP_READ                  1u
#define WG_OP_WRITE                 2u
#define WG_OP_FILL                  3u
#define WG_OP_INSERT                4u
#define WG_OP_DELETE                5u
#define WG_OP_FIND                  6u
#define WG_OP_REPAIR                7u
#define WG_OP_SYNC                  8u

#define WG_ST_OK                    0u
#define WG_ST_PROTECT               1u
#define WG_ST_FULL                  2u
#define WG_ST_NOT_FOUND             3u
#define WG_ST_UE                    4u
#define WG_ST_BAD_INDEX             5u
#define WG_ST_LOCKED                6u
#define WG_ST_BAD_VALUE             7u

/* Bit positions in the 320-bit command data and response */
#define WG_HASH_KEY_BIT             0u
#define WG_HASH_RESULT_BIT          128u
#define WG_HASH_VIEW0_BIT           192u
#define WG_HASH_VIEW1_BIT           193u
#define WG_ACL_VALUE_BIT            0u
#define WG_ACL_MASK_BIT             128u
#define WG_ACL_VALID_BIT            256u
#define WG_TRIE_NODE_BITMAP_BIT     0u
#define WG_TRIE_NODE_BASE_BIT       256u
#define WG_TRIE_NODE_VIEW0_BIT      272u
#define WG_TRIE_NODE_VIEW1_BIT      273u
#define WG_TRIE_ENTRY_CHILD_VALID_BIT  0u
#define WG_TRIE_ENTRY_CHILD_BIT     1u
#define WG_TRIE_ENTRY_RESULT_VALID_BIT 17u
#define WG_TRIE_ENTRY_RESULT_BIT    18u
#define WG_TRIE_ENTRY_VIEW0_BIT     34u
#define WG_TRIE_ENTRY_VIEW1_BIT     35u
#define WG_TRIE_RESULT_VIEW0_BIT    63u
#define WG_TRIE_RESULT_VIEW1_BIT    64u
#define WG_TRIE_ROOT_NODE_BIT       0u
#define WG_TRIE_ROOT_VALID_BIT      16u
#define WG_TRIE_ROOT_IPV4           0u
#define WG_TRIE_ROOT_IPV6           1u
#define WG_POLICER_RATE_BIT         0u
#define WG_POLICER_BURST_BIT        32u
#define WG_POLICER_TOKENS_BIT       0u
#define WG_POLICER_RESERVED_BIT     64u
#define WG_POLICER_UPDATE_BIT       96u
#define WG_COUNTER_PACKETS_BIT      0u
#define WG_COUNTER_BYTES_BIT        64u
#define WG_COUNTER_INVALID_BIT      128u

/* Stream identity key {port, method, vid, mac}, result the filter index */
#define WG_STREAM_KEY_MAC_BIT       0u
#define WG_STREAM_KEY_VID_BIT       48u
#define WG_STREAM_KEY_METHOD_BIT    60u
#define WG_STREAM_KEY_PORT_BIT      62u

/* Filter configuration, filter_cfg_t */
#define WG_FILTER_PCP_BIT           0u
#define WG_FILTER_PCP_ANY_BIT       3u
#define WG_FILTER_GATE_BIT          4u
#define WG_FILTER_GATE_EN_BIT       9u
#define WG_FILTER_METER_BIT         10u
#define WG_FILTER_METER_EN_BIT      17u
#define WG_FILTER_MAX_SDU_BIT       18u
#define WG_FILTER_MAX_SDU_EN_BIT    34u
#define WG_FILTER_BLOCK_OVERSIZE_BIT 35u
#define WG_FILTER_LOG_BIT           36u
#define WG_FILTER_CLEAR_AT_ACT_BIT  37u

/* Filter counters, target 1 and target 2 */
#define WG_FILTER_MATCHING_BIT      0u
#define WG_FILTER_PASSING_BIT       64u
#define WG_FILTER_NOT_PASSING_BIT   128u
#define WG_FILTER_PASSING_SDU_BIT   0u
#define WG_FILTER_NOT_PASSING_SDU_BIT 64u
#define WG_FILTER_RED_BIT           128u
#define WG_FILTER_INVALID_BIT       192u

/* Gate configuration, gate_cfg_t, and list entry, gate_entry_t */
#define WG_GATE_BASE_BIT            0u
#define WG_GATE_INITIAL_OPEN_BIT    64u
#define WG_GATE_RESTART_OPEN_BIT    65u
#define WG_GATE_CLOSED_ON_INVALID_BIT 66u
#define WG_GATE_CLEAR_AT_ACT_BIT    67u
#define WG_GATE_LENGTH_BIT          68u
#define WG_GATE_ENTRY_INTERVAL_BIT  0u
#define WG_GATE_ENTRY_OPEN_BIT      32u
#define WG_GATE_ENTRY_IPV_BIT       33u
#define WG_GATE_ENTRY_IPV_EN_BIT    36u
#define WG_GATE_MIN_NS              1024u

/* Meter configuration, meter_cfg_t, and state, meter_state_t */
#define WG_METER_CIR_BIT            0u
#define WG_METER_CBS_BIT            32u
#define WG_METER_EIR_BIT            64u
#define WG_METER_EBS_BIT            96u
#define WG_METER_COUPLING_BIT       128u
#define WG_METER_COLOR_AWARE_BIT    129u
#define WG_METER_DROP_YELLOW_BIT    130u
#define WG_METER_MARK_ALL_RED_BIT   131u
#define WG_METER_CLEAR_AT_ACT_BIT   132u
#define WG_METER_TC_BIT             0u
#define WG_METER_TE_BIT             64u
#define WG_METER_VC_BIT             128u
#define WG_METER_VE_BIT             160u
#define WG_METER_UPDATE_BIT         192u

/* HOST TEST LOOKUP */
#define WG_REG_TEST_REQ(k)          (0x0500u + 4u * (unsigned)(k))
#define WG_REG_TEST_VIEW            0x0580u
#define WG_REG_TEST_GO              0x0584u
#define WG_REG_TEST_STATUS          0x0588u
#define WG_REG_TEST_RESULT(k)       (0x0590u + 4u * (unsigned)(k))
#define WG_TEST_REQ_WORDS           21u
#define WG_TEST_RESULT_WORDS        3u

#define WG_TEST_STATUS_BUSY         0x00000001u
#define WG_TEST_STATUS_DONE         0x00000002u

/* Lookup request, lookup_req_t bit positions of the stream fields */
#define WG_REQ_BITS                 669u
#define WG_REQ_JUMP_GEN_BIT         661u
#define WG_REQ_TIME_LO_BIT          629u
#define WG_REQ_DEI_BIT              628u
#define WG_REQ_PORT_BIT             623u

/* INTERRUPTS */
#define WG_REG_IRQ_STATUS           0x0600u
#define WG_REG_IRQ_ENABLE           0x0604u
#define WG_REG_IRQ_PENDING          0x0608u

#define WG_IRQ_ACTIVATED            0u
#define WG_IRQ_ARM_REJECT           1u
#define WG_IRQ_ECC_CORR             2u
#define WG_IRQ_ECC_UNCORR           3u
#define WG_IRQ_LOG_PEND             4u
#define WG_IRQ_LOG_OVF              5u
#define WG_IRQ_LOG_BUSERR           6u
#define WG_IRQ_DEC_FAULT            7u
#define WG_IRQ_CMD_DONE             8u
#define WG_IRQ_TIMER                9u
#define WG_IRQ_STREAM               10u
#define WG_NUM_IRQ                  11u
#define WG_IRQ_BIT(cause)           (1u << (unsigned)(cause))

/* LOG RING */
#define WG_REG_LOG_BASE_LO          0x0700u
#define WG_REG_LOG_BASE_HI          0x0704u
#define WG_REG_LOG_SIZE             0x0708u
#define WG_REG_LOG_HEAD             0x070Cu
#define WG_REG_LOG_TAIL             0x0710u
#define WG_REG_LOG_CTRL             0x0714u
#define WG_REG_LOG_STATUS           0x0718u
#define WG_REG_LOG_OVF              0x071Cu

#define WG_LOG_BASE_LO_MASK         0xFFFFFFE0u
#define WG_LOG_SIZE_MASK            0x0001FFFFu
#define WG_LOG_SIZE_MIN             2u
#define WG_LOG_SIZE_MAX             65536u
#define WG_LOG_INDEX_MASK           0x0000FFFFu
#define WG_LOG_CTRL_ENABLE          0x00000001u
#define WG_LOG_STATUS_RUN           0x00000001u
#define WG_LOG_STATUS_BUSERR        0x00000002u
#define WG_LOG_STATUS_OUTSTANDING_SHIFT 4u
#define WG_LOG_STATUS_OUTSTANDING_MASK  0x000000F0u
#define WG_LOG_STATUS_FIFO_SHIFT    8u
#define WG_LOG_STATUS_FIFO_MASK     0x00001F00u

#define WG_LOG_RECORD_BYTES         32u
#define WG_LOG_CAUSE_DENY           1u
#define WG_LOG_CAUSE_POLICER        2u
#define WG_LOG_CAUSE_SAFE           3u
#define WG_LOG_CAUSE_OVERRUN        4u
#define WG_LOG_CAUSE_LOST           5u
#define WG_LOG_CAUSE_UE             6u
#define WG_LOG_CAUSE_STREAM         7u
#define WG_LOG_FLAG_EPOCH           0x01u
#define WG_LOG_FLAG_PERMIT          0x02u
#define WG_LOG_FLAG_RULE_HIT        0x04u
#define WG_LOG_FLAG_SAFE            0x08u
#define WG_LOG_FLAG_POLICER_EXCEED  0x10u
#define WG_LOG_FLAG_NO_MATCH        0x20u

/* Bytes 28-31 of a stream record */
#define WG_LOG_STREAM_FILTER_MASK   0x000000FFu
#define WG_LOG_STREAM_METER_DROP    0x00000100u
#define WG_LOG_STREAM_GATE_CLOSED   0x00000200u
#define WG_LOG_STREAM_FILTER_BLOCKED 0x00000400u

/* STREAM FILTERING AND GATING */
#define WG_REG_FILTER_BLOCKED(k)    (0x0800u + 4u * (unsigned)(k))
#define WG_REG_GATE_CLOSED          0x0820u
#define WG_REG_METER_RED(k)         (0x0830u + 4u * (unsigned)(k))
#define WG_REG_STREAM_STATUS        0x0840u

#define WG_STREAM_STATUS_GATE_RESTART   0x00000001u
#define WG_STREAM_STATUS_JUMP_GEN_SHIFT 8u
#define WG_STREAM_STATUS_JUMP_GEN_MASK  0x0000FF00u

/* EVENT COUNTERS */
#define WG_REG_KEYQ_OVF(p)          (0x1000u + 4u * (unsigned)(p))
#define WG_REG_OVERRUN(p)           (0x1080u + 4u * (unsigned)(p))
#define WG_REG_LOST(p)              (0x1100u + 4u * (unsigned)(p))
#define WG_REG_FE_ORPHAN(p)         (0x1180u + 4u * (unsigned)(p))
#define WG_REG_FE_MISSING(p)        (0x1200u + 4u * (unsigned)(p))
#define WG_REG_ECC_CORR(t)          (0x1280u + 4u * (unsigned)(t))
#define WG_REG_ECC_UNCORR(t)        (0x12C0u + 4u * (unsigned)(t))
#define WG_REG_FE_FCS               0x1300u

/* DECISION DESCRIPTOR, desc_t bit positions */
#define WG_DESC_BITS                76u
#define WG_DESC_DROP_ELIGIBLE_BIT   75u
#define WG_DESC_FILTER_BLOCKED_BIT  74u
#define WG_DESC_GATE_CLOSED_BIT     73u
#define WG_DESC_METER_DROP_BIT      72u
#define WG_DESC_PERMIT_BIT          71u
#define WG_DESC_EGRESS_BIT          39u
#define WG_DESC_TUNNEL_BIT          31u
#define WG_DESC_QUEUE_BIT           28u
#define WG_DESC_REMARK_EN_BIT       27u
#define WG_DESC_REMARK_DSCP_BIT     21u
#define WG_DESC_MIRROR_BIT          20u
#define WG_DESC_LOG_BIT             19u
#define WG_DESC_EPOCH_BIT           18u
#define WG_DESC_RULE_HIT_BIT        17u
#define WG_DESC_RULE_BIT            9u
#define WG_DESC_NO_MATCH_BIT        8u
#define WG_DESC_DEFAULT_ROUTE_BIT   7u
#define WG_DESC_SAFE_BIT            6u
#define WG_DESC_OVERRUN_BIT         5u
#define WG_DESC_POLICER_EXCEED_BIT  4u
#define WG_DESC_LOOKUP_FAULT_BIT    3u
#define WG_DESC_MALFORMED_BIT       2u
#define WG_DESC_TRUNCATED_BIT       1u
#define WG_DESC_BEYOND_WINDOW_BIT   0u

#endif
