/* Drayton-IFU performance events */

#ifndef DIF_IFU_EVENTS_H
#define DIF_IFU_EVENTS_H

/*
 * The IFU has no CSRs of its own. Each cycle it pulses one bit of events_o
 * per event, and the core counts these pulses in its hardware performance
 * counters. DIF_IFU_EVENT_BIT_* gives the bit of events_o, with bit 0 the
 * last field of perf_events_t. DIF_IFU_EVENT_* gives the value that an
 * mhpmeventN selector holds to count the event. It is the bit plus one,
 * because a selector of zero counts nothing.
 */

#define DIF_IFU_EVENT_BIT_BLOCK_COMMITTED    0u
#define DIF_IFU_EVENT_BIT_BUS_EMPTY          1u
#define DIF_IFU_EVENT_BIT_BUS_STALL          2u
#define DIF_IFU_EVENT_BIT_UOP_CACHE_HIT      3u
#define DIF_IFU_EVENT_BIT_UOP_CACHE_ACCESS   4u
#define DIF_IFU_EVENT_BIT_PREFETCH_ISSUED    5u
#define DIF_IFU_EVENT_BIT_FILL_ISSUED        6u
#define DIF_IFU_EVENT_BIT_ITLB_MISS          7u
#define DIF_IFU_EVENT_BIT_ITLB_ACCESS        8u
#define DIF_IFU_EVENT_BIT_ICACHE_MISS        9u
#define DIF_IFU_EVENT_BIT_ICACHE_ACCESS      10u
#define DIF_IFU_EVENT_BIT_L2_READ_LOST       11u
#define DIF_IFU_EVENT_BIT_RAS_FULL           12u
#define DIF_IFU_EVENT_BIT_FTQ_FULL           13u
#define DIF_IFU_EVENT_BIT_REDIRECT_PREDECODE 14u
#define DIF_IFU_EVENT_BIT_REDIRECT_BACKEND   15u
#define DIF_IFU_EVENT_BIT_OVERRIDE_P4        16u
#define DIF_IFU_EVENT_BIT_OVERRIDE_P3        17u
#define DIF_IFU_EVENT_BIT_OVERRIDE_P2        18u
#define DIF_IFU_EVENT_BIT_BLOCK_PREDICTED    19u
#define DIF_IFU_EVENT_BIT_UOP_CACHE_COMMITTED 20u

#define DIF_IFU_EVENT_COUNT 21u

/* Selector value of an event bit, and back */
#define DIF_IFU_EVENT_SELECTOR(bit) ((bit) + 1u)
#define DIF_IFU_EVENT_TO_BIT(selector) ((selector) - 1u)

#define DIF_IFU_EVENT_BLOCK_COMMITTED    1u
#define DIF_IFU_EVENT_BUS_EMPTY          2u
#define DIF_IFU_EVENT_BUS_STALL          3u
#define DIF_IFU_EVENT_UOP_CACHE_HIT      4u
#define DIF_IFU_EVENT_UOP_CACHE_ACCESS   5u
#define DIF_IFU_EVENT_PREFETCH_ISSUED    6u
#define DIF_IFU_EVENT_FILL_ISSUED        7u
#define DIF_IFU_EVENT_ITLB_MISS          8u
#define DIF_IFU_EVENT_ITLB_ACCESS        9u
#define DIF_IFU_EVENT_ICACHE_MISS        10u
#define DIF_IFU_EVENT_ICACHE_ACCESS      11u
#define DIF_IFU_EVENT_L2_READ_LOST       12u
#define DIF_IFU_EVENT_RAS_FULL           13u
#define DIF_IFU_EVENT_FTQ_FULL           14u
#define DIF_IFU_EVENT_REDIRECT_PREDECODE 15u
#define DIF_IFU_EVENT_REDIRECT_BACKEND   16u
#define DIF_IFU_EVENT_OVERRIDE_P4        17u
#define DIF_IFU_EVENT_OVERRIDE_P3        18u
#define DIF_IFU_EVENT_OVERRIDE_P2        19u
#define DIF_IFU_EVENT_BLOCK_PREDICTED    20u
#define DIF_IFU_EVENT_UOP_CACHE_COMMITTED 21u

/*
 * Micro-op cache hit rate: UOP_CACHE_COMMITTED over BLOCK_COMMITTED, the
 * share of committed blocks whose micro-ops came from the micro-op cache.
 * UOP_CACHE_HIT counts tag hits on any path and is not that rate.
 */

#endif /* DIF_IFU_EVENTS_H */
