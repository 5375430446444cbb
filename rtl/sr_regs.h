#ifndef SR_REGS_H
#define SR_REGS_H

/* OFFSETS */

#define SR_ID_OFFSET           0x000u
#define SR_BUILD_OFFSET        0x004u
#define SR_STRAPS_OFFSET       0x008u
#define SR_LINK_OFFSET         0x00Cu
#define SR_EPOCH_OFFSET        0x010u
#define SR_LABEL_OFFSET        0x014u
#define SR_OVERRIDE_OFFSET     0x018u
#define SR_REMOVAL_OFFSET      0x01Cu
#define SR_RECORD_COUNT_OFFSET 0x020u
#define SR_RECORD_LOST_OFFSET  0x024u
#define SR_RECORD_LOW_OFFSET   0x028u
#define SR_RECORD_HIGH_OFFSET  0x02Cu
#define SR_RECORD_POP_OFFSET   0x030u
#define SR_IRQ_STATUS_OFFSET   0x040u
#define SR_IRQ_ENABLE_OFFSET   0x044u

/* Flit counters exist for network ports 1 to N, error counters for ports 0 to N */
#define SR_FLIT_IN_OFFSET(port)  (0x100u + 8u * (unsigned)(port))
#define SR_FLIT_OUT_OFFSET(port) (0x104u + 8u * (unsigned)(port))
#define SR_ERRORS_OFFSET(port)   (0x200u + 4u * (unsigned)(port))

/* FIELD ACCESS */

#define SR_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define SR_FIELD_SET(field, value) (((unsigned)(value) << field##_SHIFT) & field##_MASK)

/* BUILDS AND PORTS */

#define SR_NUM_NET_PORTS(num_dims) (2u * (unsigned)(num_dims))
#define SR_NUM_SUBNETS(num_dims)   (2u * ((unsigned)(num_dims) - 1u))

#define SR_DIM_X 0u
#define SR_DIM_Y 1u
#define SR_DIM_Z 2u
#define SR_DIM_W 3u

#define SR_PORT_LOCAL      0u
#define SR_PORT_PLUS(dim)  (1u + 2u * (unsigned)(dim))
#define SR_PORT_MINUS(dim) (2u + 2u * (unsigned)(dim))

/* ID */

#define SR_ID_VALUE 0x53520001u

/* BUILD */

#define SR_BUILD_NUM_DIMS_SHIFT  0u
#define SR_BUILD_NUM_DIMS_MASK   0x0000000Fu
#define SR_BUILD_BUF_DEPTH_SHIFT 4u
#define SR_BUILD_BUF_DEPTH_MASK  0x00000FF0u

/* STRAPS */

#define SR_STRAPS_NODE_SHIFT   0u
#define SR_STRAPS_NODE_MASK    0x0000FFFFu
#define SR_STRAPS_EXTENT_SHIFT 16u
#define SR_STRAPS_EXTENT_MASK  0xFFFF0000u

/* Coordinates of node_i, extent_i, src and dst, 4 bits per dimension from x */
#define SR_COORD_SHIFT(dim)      (4u * (unsigned)(dim))
#define SR_COORD_MASK(dim)       (0xFu << SR_COORD_SHIFT(dim))
#define SR_COORD_GET(value, dim) (((value) >> SR_COORD_SHIFT(dim)) & 0xFu)

/* LINK AND OVERRIDE */

#define SR_PORT_BIT(port) (1u << ((unsigned)(port) - 1u))

/* EPOCH */

#define SR_EPOCH_ACTIVE_SHIFT 0u
#define SR_EPOCH_ACTIVE_MASK  0x0000000Fu
#define SR_EPOCH_TARGET_SHIFT 4u
#define SR_EPOCH_TARGET_MASK  0x000000F0u
#define SR_EPOCH_ROUTE_SHIFT  8u
#define SR_EPOCH_ROUTE_MASK   0x00000F00u
#define SR_EPOCH_PHASE_SHIFT  12u
#define SR_EPOCH_PHASE_MASK   0x00003000u
#define SR_EPOCH_CHANGE_SHIFT 16u
#define SR_EPOCH_CHANGE_MASK  0x00010000u

#define SR_EPOCH_PHASE_IDLE     0u
#define SR_EPOCH_PHASE_LABELING 1u
#define SR_EPOCH_PHASE_DRAINING 2u

/* LABEL */

#define SR_LABEL_SHIFT(subnet)      (2u * (unsigned)(subnet))
#define SR_LABEL_MASK(subnet)       (0x3u << SR_LABEL_SHIFT(subnet))
#define SR_LABEL_GET(value, subnet) (((value) >> SR_LABEL_SHIFT(subnet)) & 0x3u)

#define SR_LABEL_SAFE   0u
#define SR_LABEL_UNSAFE 1u
#define SR_LABEL_FAULTY 2u

/* REMOVAL */

#define SR_REMOVAL_CMD_SHIFT  0u
#define SR_REMOVAL_CMD_MASK   0x00000001u
#define SR_REMOVAL_DONE_SHIFT 1u
#define SR_REMOVAL_DONE_MASK  0x00000002u

/* RECORDS */

#define SR_RECORD_LOW_DST_SHIFT    0u
#define SR_RECORD_LOW_DST_MASK     0x0000FFFFu
#define SR_RECORD_LOW_SRC_SHIFT    16u
#define SR_RECORD_LOW_SRC_MASK     0xFFFF0000u

#define SR_RECORD_HIGH_TAG_SHIFT   0u
#define SR_RECORD_HIGH_TAG_MASK    0x0000FFFFu
#define SR_RECORD_HIGH_EPOCH_SHIFT 16u
#define SR_RECORD_HIGH_EPOCH_MASK  0x000F0000u
#define SR_RECORD_HIGH_VC_SHIFT    20u
#define SR_RECORD_HIGH_VC_MASK     0x00300000u
#define SR_RECORD_HIGH_PORT_SHIFT  22u
#define SR_RECORD_HIGH_PORT_MASK   0x03C00000u
#define SR_RECORD_HIGH_KIND_SHIFT  26u
#define SR_RECORD_HIGH_KIND_MASK   0x1C000000u
#define SR_RECORD_HIGH_VALID_SHIFT 31u
#define SR_RECORD_HIGH_VALID_MASK  0x80000000u

#define SR_RECORD_KIND_ROUTE_FAIL   0u
#define SR_RECORD_KIND_CUT          1u
#define SR_RECORD_KIND_UNCONFIRMED  2u
#define SR_RECORD_KIND_TRUNCATION   3u
#define SR_RECORD_KIND_EPOCH_CHANGE 4u

/* The VC field is {class, vc} */
#define SR_VC_CLASS(vc)    (((unsigned)(vc) >> 1) & 0x1u)
#define SR_VC_IN_CLASS(vc) ((unsigned)(vc) & 0x1u)

#define SR_CLASS_REQUEST  0u
#define SR_CLASS_RESPONSE 1u

/* INTERRUPT */

#define SR_IRQ_EPOCH    0x00000001u
#define SR_IRQ_RECORD   0x00000002u
#define SR_IRQ_OVERFLOW 0x00000004u
#define SR_IRQ_REMOVED  0x00000008u
#define SR_IRQ_ALL      0x0000000Fu

#endif
