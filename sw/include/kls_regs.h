/* kalsilite-llc registers */
#ifndef KLS_REGS_H
#define KLS_REGS_H

/* Global registers */
#define KLS_ID                          0x0000u
#define KLS_ID_VERSION_SHIFT            0
#define KLS_ID_VERSION_MASK             0x0000FFFFu
#define KLS_ID_BLOCK_SHIFT              16
#define KLS_ID_BLOCK_MASK               0xFFFF0000u
#define KLS_ID_BLOCK_VALUE              0x4B4Cu

#define KLS_GEOMETRY                    0x0004u
#define KLS_GEOMETRY_SLICES_SHIFT       0
#define KLS_GEOMETRY_SLICES_MASK        0x000000FFu
#define KLS_GEOMETRY_WAYS_SHIFT         8
#define KLS_GEOMETRY_WAYS_MASK          0x0000FF00u
#define KLS_GEOMETRY_SETS_SHIFT         16
#define KLS_GEOMETRY_SETS_MASK          0xFFFF0000u

#define KLS_AGENTS                      0x0008u
#define KLS_AGENTS_CORES_SHIFT          0
#define KLS_AGENTS_CORES_MASK           0x000000FFu
#define KLS_AGENTS_CLUSTER_CORES_SHIFT  8
#define KLS_AGENTS_CLUSTER_CORES_MASK   0x0000FF00u
#define KLS_AGENTS_PARTITIONS_SHIFT     16
#define KLS_AGENTS_PARTITIONS_MASK      0x00FF0000u
#define KLS_AGENTS_TRACKERS_SHIFT       24
#define KLS_AGENTS_TRACKERS_MASK        0xFF000000u

#define KLS_BUFFERS                     0x000Cu
#define KLS_BUFFERS_POOL_ENTRIES_SHIFT  0
#define KLS_BUFFERS_POOL_ENTRIES_MASK   0x0000FFFFu
#define KLS_BUFFERS_INGRESS_SHIFT       16
#define KLS_BUFFERS_INGRESS_MASK        0x00FF0000u
#define KLS_BUFFERS_WB_ENTRIES_SHIFT    24
#define KLS_BUFFERS_WB_ENTRIES_MASK     0xFF000000u

#define KLS_CTRL                        0x0010u
#define KLS_CTRL_ENABLE                 0x00000001u
#define KLS_CTRL_IRQ_ENABLE             0x00000002u

/* One bit per slice */
#define KLS_STATUS                      0x0014u
#define KLS_STATUS_INIT_DONE(slice)     (1u << (slice))

/* One bit per slice, write one to clear */
#define KLS_IRQ_STATUS                  0x0018u
#define KLS_IRQ_STATUS_ERROR(slice)     (1u << (slice))

#define KLS_MAINT_CMD                   0x0020u
#define KLS_MAINT_CMD_SET_SHIFT         0
#define KLS_MAINT_CMD_SET_MASK          0x000003FFu
#define KLS_MAINT_CMD_WAY_SHIFT         16
#define KLS_MAINT_CMD_WAY_MASK          0x000F0000u
#define KLS_MAINT_CMD_OP_SHIFT          24
#define KLS_MAINT_CMD_OP_MASK           0x03000000u
#define KLS_MAINT_CMD_SLICE_SHIFT       28
#define KLS_MAINT_CMD_SLICE_MASK        0x70000000u
#define KLS_MAINT_CMD_GO                0x80000000u

/* Maintenance operations */
#define KLS_MAINT_OP_DELETE             0u
#define KLS_MAINT_OP_READ_TAG           1u
#define KLS_MAINT_OP_READ_MAP           2u
#define KLS_MAINT_OP_RESTORE            3u

/* Command word for MAINT_CMD, with GO set */
#define KLS_MAINT_CMD_WORD(slice, op, set, way) \
  (KLS_MAINT_CMD_GO | \
   (((unsigned)(slice) << KLS_MAINT_CMD_SLICE_SHIFT) & KLS_MAINT_CMD_SLICE_MASK) | \
   (((unsigned)(op) << KLS_MAINT_CMD_OP_SHIFT) & KLS_MAINT_CMD_OP_MASK) | \
   (((unsigned)(way) << KLS_MAINT_CMD_WAY_SHIFT) & KLS_MAINT_CMD_WAY_MASK) | \
   (((unsigned)(set) << KLS_MAINT_CMD_SET_SHIFT) & KLS_MAINT_CMD_SET_MASK))

/* Partition configuration blocks */
#define KLS_PART_BASE(part)             (0x0100u + 0x20u * (unsigned)(part))

#define KLS_PART_WAY_MASK(part)         (KLS_PART_BASE(part) + 0x00u)

#define KLS_PART_LINES(part)            (KLS_PART_BASE(part) + 0x04u)
#define KLS_PART_LINES_MIN_SHIFT        0
#define KLS_PART_LINES_MIN_MASK         0x0000FFFFu
#define KLS_PART_LINES_MAX_SHIFT        16
#define KLS_PART_LINES_MAX_MASK         0xFFFF0000u

#define KLS_PART_TRACKERS(part)         (KLS_PART_BASE(part) + 0x08u)
#define KLS_PART_TRACKERS_RESERVED_SHIFT 0
#define KLS_PART_TRACKERS_RESERVED_MASK 0x0000003Fu
#define KLS_PART_TRACKERS_MAX_SHIFT     8
#define KLS_PART_TRACKERS_MAX_MASK      0x00003F00u

#define KLS_PART_ENTRIES(part)          (KLS_PART_BASE(part) + 0x0Cu)
#define KLS_PART_ENTRIES_RESERVED_SHIFT 0
#define KLS_PART_ENTRIES_RESERVED_MASK  0x0000007Fu
#define KLS_PART_ENTRIES_MAX_SHIFT      8
#define KLS_PART_ENTRIES_MAX_MASK       0x00007F00u

#define KLS_PART_WEIGHT(part)           (KLS_PART_BASE(part) + 0x10u)
#define KLS_PART_WEIGHT_MASK            0x0000000Fu

#define KLS_PART_QUOTAS(part)           (KLS_PART_BASE(part) + 0x14u)
#define KLS_PART_QUOTAS_POOL_SHIFT      0
#define KLS_PART_QUOTAS_POOL_MASK       0x000007FFu
#define KLS_PART_QUOTAS_STASH_SHIFT     16
#define KLS_PART_QUOTAS_STASH_MASK      0x001F0000u

/* Bit t lets I/O writes of the partition stash into partition t */
#define KLS_PART_STASH_PERMIT(part)     (KLS_PART_BASE(part) + 0x18u)

/* Slice blocks */
#define KLS_SLICE_BASE(slice)           (0x1000u + 0x1000u * (unsigned)(slice))

#define KLS_SLICE_ERR(slice)            (KLS_SLICE_BASE(slice) + 0x000u)
#define KLS_SLICE_ERR_CODE_SHIFT        0
#define KLS_SLICE_ERR_CODE_MASK         0x0000001Fu
#define KLS_SLICE_ERR_WAY_SHIFT         8
#define KLS_SLICE_ERR_WAY_MASK          0x00000F00u
#define KLS_SLICE_ERR_SET_SHIFT         16
#define KLS_SLICE_ERR_SET_MASK          0x03FF0000u
#define KLS_SLICE_ERR_VALID             0x80000000u

#define KLS_SLICE_ERR_COUNT(slice)      (KLS_SLICE_BASE(slice) + 0x004u)
#define KLS_SLICE_ERR_COUNT_MASK        0x0000FFFFu

#define KLS_SLICE_STATUS(slice)         (KLS_SLICE_BASE(slice) + 0x008u)
#define KLS_SLICE_STATUS_INIT_DONE      0x00000001u

/* Error reports dropped by a full error queue, cleared with SLICE_ERR */
#define KLS_SLICE_ERR_DROPPED(slice)    (KLS_SLICE_BASE(slice) + 0x00Cu)
#define KLS_SLICE_ERR_DROPPED_MASK      0x0000FFFFu

#define KLS_SLICE_MAINT_RSP_LO(slice)   (KLS_SLICE_BASE(slice) + 0x010u)
#define KLS_SLICE_MAINT_RSP_HI(slice)   (KLS_SLICE_BASE(slice) + 0x014u)
#define KLS_MAINT_RSP_HI_NOT_SERVED     0x80000000u
#define KLS_MAINT_RSP_HI_DONE           0x40000000u

/* Tag read response fields, in the 64-bit response */
#define KLS_MAINT_TAG_VALID_BIT         0
#define KLS_MAINT_TAG_DIRTY_BIT         1
#define KLS_MAINT_TAG_STASH_BIT         2
#define KLS_MAINT_TAG_POISON_SHIFT      3
#define KLS_MAINT_TAG_PART_SHIFT        7
#define KLS_MAINT_TAG_DIR_MODE_SHIFT    11
#define KLS_MAINT_TAG_DIR_SHIFT         13
#define KLS_MAINT_TAG_TAG_SHIFT         23
#define KLS_MAINT_TAG_UNCORRECTABLE_BIT 54
#define KLS_MAINT_TAG_DELETED_BIT       55

/* Deletion-map row read response fields */
#define KLS_MAINT_MAP_WAYS_MASK         0x0000FFFFu
#define KLS_MAINT_MAP_UNCORRECTABLE_BIT 16

#define KLS_SLICE_MAINT_STATUS(slice)   (KLS_SLICE_BASE(slice) + 0x018u)
#define KLS_SLICE_MAINT_STATUS_VALID    0x00000001u
#define KLS_SLICE_MAINT_STATUS_COUNT_SHIFT 4
#define KLS_SLICE_MAINT_STATUS_COUNT_MASK 0x00000070u

/* Suspect table */
#define KLS_SLICE_SUSPECT_OVERFLOW(slice) (KLS_SLICE_BASE(slice) + 0x01Cu)
#define KLS_SLICE_SUSPECT_OVERFLOW_MASK 0x0000FFFFu
#define KLS_SLICE_SUSPECT(slice, index) (KLS_SLICE_BASE(slice) + 0x040u + 4u * (unsigned)(index))
#define KLS_SLICE_SUSPECT_SET_MASK      0x000003FFu
#define KLS_SLICE_SUSPECT_WAY_SHIFT     16
#define KLS_SLICE_SUSPECT_WAY_MASK      0x000F0000u
#define KLS_SLICE_SUSPECT_COUNT_SHIFT   24
#define KLS_SLICE_SUSPECT_COUNT_MASK    0x03000000u
#define KLS_SLICE_SUSPECT_VALID         0x80000000u

/* Counter blocks of one partition in one slice */
#define KLS_SLICE_PART_BASE(slice, part) \
  (KLS_SLICE_BASE(slice) + 0x100u + 0x20u * (unsigned)(part))

#define KLS_SLICE_OCCUPANCY(slice, part) (KLS_SLICE_PART_BASE(slice, part) + 0x00u)
#define KLS_SLICE_OCCUPANCY_MASK        0x0000FFFFu
#define KLS_SLICE_POOL_USED(slice, part) (KLS_SLICE_PART_BASE(slice, part) + 0x04u)
#define KLS_SLICE_POOL_USED_MASK        0x000007FFu
#define KLS_SLICE_HITS(slice, part)     (KLS_SLICE_PART_BASE(slice, part) + 0x08u)
#define KLS_SLICE_MISSES(slice, part)   (KLS_SLICE_PART_BASE(slice, part) + 0x0Cu)
#define KLS_SLICE_STASHES(slice, part)  (KLS_SLICE_PART_BASE(slice, part) + 0x10u)
#define KLS_SLICE_STASH_MEMORY(slice, part) (KLS_SLICE_PART_BASE(slice, part) + 0x14u)

/* Error codes of SLICE_ERR */
#define KLS_ERR_NONE                    0u
#define KLS_ERR_TAG_CORRECTED           1u
#define KLS_ERR_TAG_FATAL               2u
#define KLS_ERR_DATA_CORRECTED          3u
#define KLS_ERR_DATA_POISONED           4u
#define KLS_ERR_POOL_CORRECTED          5u
#define KLS_ERR_POOL_FATAL              6u
#define KLS_ERR_MAP_CORRECTED           7u
#define KLS_ERR_MAP_FATAL               8u
#define KLS_ERR_AXI_READ                9u
#define KLS_ERR_AXI_WRITE               10u
#define KLS_ERR_BAD_OPCODE              11u
#define KLS_ERR_BAD_ACK                 12u
#define KLS_ERR_BAD_WRITE_DATA          13u
#define KLS_ERR_SUSPECT_FULL            14u
#define KLS_ERR_SUSPECT_DELETE          15u
#define KLS_ERR_BUF_CORRECTED           16u
#define KLS_ERR_BUF_POISONED            17u

#endif
