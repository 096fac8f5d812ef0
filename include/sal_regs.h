/* ============================================================================
 * sal_regs.h : Salado-HN register map for software
 * ============================================================================ */

#ifndef SAL_REGS_H
#define SAL_REGS_H

/* ============================================================================
 * Register offsets (bytes from the APB base)
 * ============================================================================ */

#define SAL_REG_ID                      0x000u
#define SAL_REG_CONFIG                  0x004u
#define SAL_REG_MODE                    0x008u
#define SAL_REG_CLUSTER_EN              0x00Cu
#define SAL_REG_DRAINED                 0x010u
#define SAL_REG_ERROR_INFO              0x020u
#define SAL_REG_ERROR_ADDR_LO           0x024u
#define SAL_REG_ERROR_ADDR_HI           0x028u
#define SAL_REG_ERROR_COUNT             0x02Cu
#define SAL_REG_IRQ_ENABLE              0x030u
#define SAL_REG_IRQ_STATUS              0x034u

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define SAL_ID_VALUE                    0x53410100u
#define SAL_MODE_RESET                  0x00000000u
#define SAL_DRAINED_RESET               0x00000000u
#define SAL_ERROR_INFO_RESET            0x00000000u
#define SAL_ERROR_COUNT_RESET           0x00000000u
#define SAL_IRQ_ENABLE_RESET            0x00000000u
#define SAL_IRQ_STATUS_RESET            0x00000000u

/* CLUSTER_EN resets to one set bit per cluster */
#define SAL_CLUSTER_EN_RESET(clusters)  ((1u << (clusters)) - 1u)

/* ============================================================================
 * ID (read-only, block code and release)
 * ============================================================================ */

#define SAL_ID_MINOR_SHIFT              0u
#define SAL_ID_MINOR_MASK               0x000000FFu
#define SAL_ID_MAJOR_SHIFT              8u
#define SAL_ID_MAJOR_MASK               0x0000FF00u
#define SAL_ID_BLOCK_SHIFT              16u
#define SAL_ID_BLOCK_MASK               0xFFFF0000u

/* Release 1.0 of block 0x5341 ("SA") */
#define SAL_ID_BLOCK                    0x5341u
#define SAL_ID_MAJOR                    1u
#define SAL_ID_MINOR                    0u

/* ============================================================================
 * CONFIG (read-only, build parameters)
 * ============================================================================ */

#define SAL_CONFIG_CLUSTERS_SHIFT       0u
#define SAL_CONFIG_CLUSTERS_MASK        0x0000000Fu
#define SAL_CONFIG_IO_PORTS_SHIFT       4u
#define SAL_CONFIG_IO_PORTS_MASK        0x000000F0u
#define SAL_CONFIG_TRACKERS_SHIFT       8u
#define SAL_CONFIG_TRACKERS_MASK        0x0000FF00u
#define SAL_CONFIG_SETS_LOG2_SHIFT      16u
#define SAL_CONFIG_SETS_LOG2_MASK       0x001F0000u
#define SAL_CONFIG_WAYS_SHIFT           24u
#define SAL_CONFIG_WAYS_MASK            0x1F000000u

/* Full-size build: 4 clusters, 3 I/O ports, 64 trackers, 2,048 sets, 16 ways */
#define SAL_CONFIG_FULL_SIZE            0x100B4034u

/* Layout build: 4 clusters, 3 I/O ports, 16 trackers, 256 sets, 16 ways */
#define SAL_CONFIG_LAYOUT_SIZE          0x10081034u

/* ============================================================================
 * MODE, CLUSTER_EN and DRAINED
 * ============================================================================ */

#define SAL_MODE_BROADCAST              0x00000001u

/* Bit n of CLUSTER_EN and DRAINED belongs to cluster n (requester port n) */
#define SAL_CLUSTER_BIT(cluster)        (1u << (cluster))

/* ============================================================================
 * ERROR_INFO (write 1 to VALID to clear the log and the count)
 * ============================================================================ */

#define SAL_ERROR_INFO_VALID            0x00000001u
#define SAL_ERROR_INFO_OVERFLOW         0x00000002u
#define SAL_ERROR_INFO_KIND_SHIFT       4u
#define SAL_ERROR_INFO_KIND_MASK        0x000000F0u
#define SAL_ERROR_INFO_PORT_SHIFT       8u
#define SAL_ERROR_INFO_PORT_MASK        0x00000700u
#define SAL_ERROR_INFO_OPCODE_SHIFT     16u
#define SAL_ERROR_INFO_OPCODE_MASK      0x001F0000u

/* ERROR_ADDR_HI holds address bits 39:32 */
#define SAL_ERROR_ADDR_HI_MASK          0x000000FFu

/* Error kinds */
#define SAL_ERR_NONE                    0x0u
#define SAL_ERR_UNKNOWN_OPCODE          0x1u
#define SAL_ERR_OPCODE_PORT             0x2u
#define SAL_ERR_DOMAIN                  0x3u
#define SAL_ERR_BURST                   0x4u
#define SAL_ERR_SIZE                    0x5u
#define SAL_ERR_LINE_CROSS              0x6u
#define SAL_ERR_SECOND_OUTSTANDING      0x7u
#define SAL_ERR_CLUSTER_DISABLED        0x8u
#define SAL_ERR_MEM_READ                0x9u
#define SAL_ERR_MEM_WRITE               0xAu
#define SAL_ERR_POSTED_WRITE            0xBu
#define SAL_ERR_SNOOP_RESPONSE          0xCu
#define SAL_ERR_UNEXPECTED_CR           0xDu
#define SAL_ERR_UNEXPECTED_CD           0xEu
#define SAL_ERR_UNEXPECTED_ACK          0xFu

/* ============================================================================
 * Interrupt
 * ============================================================================ */

#define SAL_IRQ_ERROR                   0x00000001u

#endif /* SAL_REGS_H */
