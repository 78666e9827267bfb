/* Nantahala-ATS register map for software */
#ifndef NAT_ATS_REGS_H
#define NAT_ATS_REGS_H

#include <stdint.h>

/* Identification */
#define NAT_ID_VALUE 0x4E415453u
#define NAT_VERSION_VALUE 0x00010000u

/* Register offsets (bytes) */
#define NAT_REG_ID 0x000u
#define NAT_REG_VERSION 0x004u
#define NAT_REG_CONTROL 0x008u
#define NAT_REG_STATUS 0x00Cu
#define NAT_REG_SWEEP_INTERVAL 0x010u
#define NAT_REG_POOL_FREE 0x014u
#define NAT_REG_STREAM_COMMAND 0x020u
#define NAT_REG_STREAM_RATE_LO 0x024u
#define NAT_REG_STREAM_RATE_HI 0x028u
#define NAT_REG_STREAM_BURST 0x02Cu
#define NAT_REG_STREAM_CONFIG 0x030u
#define NAT_REG_STREAM_E2F_LO 0x034u
#define NAT_REG_STREAM_E2F_HI 0x038u
#define NAT_REG_STREAM_BUCKET_LO 0x03Cu
#define NAT_REG_STREAM_BUCKET_HI 0x040u
#define NAT_REG_STREAM_PASS 0x044u
#define NAT_REG_STREAM_DISCARD 0x048u
#define NAT_REG_COUNT_UNCONFIGURED 0x060u
#define NAT_REG_COUNT_UNMAPPED 0x064u
#define NAT_REG_COUNT_ARRIVAL 0x068u
#define NAT_REG_COUNT_POOL 0x06Cu
#define NAT_REG_GROUP_MRT_BASE 0x400u
#define NAT_REG_QMAP_BASE 0x600u
#define NAT_REG_QUEUE_OCCUPANCY_BASE 0x800u
#define NAT_REG_QUEUE_OWNER_BASE 0xA00u

/* Table entries, one 32-bit word each */
#define NAT_REG_GROUP_MRT(group) (NAT_REG_GROUP_MRT_BASE + 4u * (uint32_t)(group))
#define NAT_REG_QMAP(key) (NAT_REG_QMAP_BASE + 4u * (uint32_t)(key))
#define NAT_REG_QUEUE_OCCUPANCY(queue) (NAT_REG_QUEUE_OCCUPANCY_BASE + 4u * (uint32_t)(queue))
#define NAT_REG_QUEUE_OWNER(queue) (NAT_REG_QUEUE_OWNER_BASE + 4u * (uint32_t)(queue))

/* Sizes of the release build; a smaller build may override them */
#ifndef NAT_NUM_PORTS
#define NAT_NUM_PORTS 8u
#endif
#ifndef NAT_PORT_BITS
#define NAT_PORT_BITS 3u
#endif
#ifndef NAT_QUEUES_PER_PORT
#define NAT_QUEUES_PER_PORT 16u
#endif
#ifndef NAT_NUM_STREAMS
#define NAT_NUM_STREAMS 1024u
#endif
#ifndef NAT_NUM_GROUPS
#define NAT_NUM_GROUPS 128u
#endif

/* Queue map key {egress, ingress, class} */
#define NAT_QMAP_KEY(egress, ingress, cls)                                   \
  (((uint32_t)(egress) << (NAT_PORT_BITS + 1u)) | ((uint32_t)(ingress) << 1) | \
   ((uint32_t)(cls) & 1u))

/* CONTROL */
#define NAT_CONTROL_GATE_ENABLE (1u << 0)
#define NAT_CONTROL_GATE_TEST (1u << 1)

/* STATUS: last error code, cleared by any write */
#define NAT_STATUS_ERROR_MASK 0xFFu

/* SWEEP_INTERVAL: cycles between sweep tokens, 0 stops the sweeper, 1 to 15 are refused */
#define NAT_SWEEP_INTERVAL_MASK 0xFFFFFu
#define NAT_SWEEP_INTERVAL_RESET 1024u
#define NAT_SWEEP_INTERVAL_MIN 16u

/* STREAM_COMMAND */
#define NAT_COMMAND_STREAM_MASK 0x3FFu
#define NAT_COMMAND_OP_SHIFT 16u
#define NAT_COMMAND_OP_MASK (3u << NAT_COMMAND_OP_SHIFT)
#define NAT_STREAM_OP_READ 0u
#define NAT_STREAM_OP_WRITE 1u
#define NAT_STREAM_OP_ENABLE 2u
#define NAT_STREAM_OP_DISABLE 3u
#define NAT_COMMAND(stream, op) \
  (((uint32_t)(stream) & NAT_COMMAND_STREAM_MASK) | ((uint32_t)(op) << NAT_COMMAND_OP_SHIFT))

/* STREAM_RATE_LO/HI: ns_per_bit, 14 integer and 24 fractional bits */
#define NAT_RATE_BITS 38u
#define NAT_RATE_FRAC_BITS 24u
#define NAT_RATE_HI_MASK 0x3Fu
#define NAT_RATE_MAX ((UINT64_C(1) << NAT_RATE_BITS) - 1u)

/* STREAM_BURST: committed burst size in bits */
#define NAT_BURST_MASK 0xFFFFFFu

/* STREAM_CONFIG */
#define NAT_CONFIG_GROUP_MASK 0x7Fu
#define NAT_CONFIG_ENABLE (1u << 16)
#define NAT_CONFIG_CONFIGURED (1u << 31)

/* STREAM_E2F_HI and STREAM_BUCKET_HI upper bits */
#define NAT_E2F_HI_MASK 0x3FFFu
#define NAT_BUCKET_HI_MASK 0xFFFFu

/* Time: 48-bit ns with 16 fractional bits */
#define NAT_TIME_BITS 48u
#define NAT_TIME_FRAC_BITS 16u
#define NAT_E2F_MAX (UINT64_C(1) << 45)

/* Group maximum residence time, ns */
#define NAT_MRT_MASK 0x0FFFFFFFu

/* Queue map entry */
#define NAT_QMAP_QUEUE_MASK 0x7Fu
#define NAT_QMAP_VALID (1u << 31)

/* Queue owner */
#define NAT_OWNER_CLASS (1u << 0)
#define NAT_OWNER_INGRESS_SHIFT 4u
#define NAT_OWNER_INGRESS_MASK (7u << NAT_OWNER_INGRESS_SHIFT)
#define NAT_OWNER_EGRESS_SHIFT 8u
#define NAT_OWNER_EGRESS_MASK (7u << NAT_OWNER_EGRESS_SHIFT)
#define NAT_OWNER_VALID (1u << 31)

/* Error codes in STATUS */
#define NAT_ERROR_NONE 0u
#define NAT_ERROR_QMAP_PORT 1u
#define NAT_ERROR_QMAP_OWNED 2u
#define NAT_ERROR_E2F_RANGE 3u
#define NAT_ERROR_MRT_RANGE 4u
#define NAT_ERROR_RATE_ZERO 5u
#define NAT_ERROR_STREAM_RANGE 6u
#define NAT_ERROR_NOT_CONFIGURED 7u
#define NAT_ERROR_ADDRESS 8u
#define NAT_ERROR_STROBE 9u
#define NAT_ERROR_GROUP_RANGE 10u
#define NAT_ERROR_QUEUE_RANGE 11u
#define NAT_ERROR_SWEEP_RANGE 12u

/* ns_per_bit = numerator / denominator ns, as 14.24 fixed point rounded up.
 * Returns 0, which the hardware refuses, for a zero denominator, a zero rate
 * or a value that does not fit. */
static inline uint64_t nat_ns_per_bit_from_ratio(uint64_t numerator, uint64_t denominator) {
  uint64_t whole;
  uint64_t remainder;
  uint64_t fraction = 0;
  uint64_t value;
  unsigned bit;

  if (denominator == 0u || numerator == 0u) return 0u;
  whole = numerator / denominator;
  remainder = numerator % denominator;
  if (whole > (NAT_RATE_MAX >> NAT_RATE_FRAC_BITS)) return 0u;

  /* Long division one fraction bit at a time; doubling is tested without
   * overflow */
  for (bit = 0; bit < NAT_RATE_FRAC_BITS; bit++) {
    fraction <<= 1;
    if (remainder >= denominator - remainder) {
      remainder -= denominator - remainder;
      fraction |= 1u;
    } else {
      remainder += remainder;
    }
  }

  value = (whole << NAT_RATE_FRAC_BITS) | fraction;
  if (remainder != 0u) value++;
  return (value > NAT_RATE_MAX) ? 0u : value;
}

/* The same from a double; ns_per_bit * 2^24 is exact, only the rounding up
 * remains */
static inline uint64_t nat_ns_per_bit_from_double(double ns_per_bit) {
  double scaled;
  uint64_t value;

  if (!(ns_per_bit > 0.0) || ns_per_bit >= 16384.0) return 0u;
  scaled = ns_per_bit * 16777216.0;
  value = (uint64_t)scaled;
  if ((double)value < scaled) value++;
  return (value > NAT_RATE_MAX) ? 0u : value;
}

/* Empty-to-full duration in time LSB, as the hardware computes it on WRITE */
static inline uint64_t nat_e2f(uint32_t burst_bits, uint64_t ns_per_bit) {
  return ((uint64_t)(burst_bits & NAT_BURST_MASK) * (ns_per_bit & NAT_RATE_MAX)) >> 8;
}

/* A WRITE is refused (NAT_ERROR_E2F_RANGE) when this is 0 */
static inline int nat_e2f_in_range(uint32_t burst_bits, uint64_t ns_per_bit) {
  return nat_e2f(burst_bits, ns_per_bit) <= NAT_E2F_MAX;
}

/* Recovery duration of a frame in time LSB, rounded up */
static inline uint64_t nat_length_recovery(uint32_t length_bytes, uint64_t ns_per_bit) {
  uint64_t product = 8u * (uint64_t)(length_bytes & 0x3FFFu) * (ns_per_bit & NAT_RATE_MAX);
  return (product + 255u) >> 8;
}

#endif
