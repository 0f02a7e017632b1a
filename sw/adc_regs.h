/* Register map of the dispatch and completion engine, as software sees it */
#ifndef ADC_REGS_H
#define ADC_REGS_H

/*
 * Every register is 32 bits wide at a byte offset from the block's base.
 * Accesses must be word aligned. An unmapped or misaligned offset returns a
 * slave error, reads as zero and ignores writes. Writes to read-only registers
 * are ignored without an error. Byte strobes apply to read-write registers and
 * to the write-1-to-clear bits.
 *
 * The masks below are those of the full-size block (256 threads, 4,096
 * domains, 64 semaphores). A build with fewer of them keeps every offset and
 * field position. Its thread numbers, thread counts, domains and semaphore
 * numbers are zero-extended into the same fields, and THREAD_EN and
 * QUAR_STATUS bits of threads that the build lacks read 0.
 */

/* Control and status */
#define ADC_CTRL                        0x000u
#define ADC_CTRL_DISPATCH_EN_SHIFT      0u
#define ADC_CTRL_DISPATCH_EN_MASK       0x00000001u
#define ADC_CTRL_RESET                  0x00000001u

#define ADC_STATUS                      0x004u
#define ADC_STATUS_INIT_DONE_SHIFT      0u
#define ADC_STATUS_INIT_DONE_MASK       0x00000001u
#define ADC_STATUS_RESET                0x00000000u

#define ADC_THREADS                     0x008u
#define ADC_THREADS_IN_FLIGHT_SHIFT     0u
#define ADC_THREADS_IN_FLIGHT_MASK      0x000001ffu
#define ADC_THREADS_FREE_SHIFT          16u
#define ADC_THREADS_FREE_MASK           0x01ff0000u

#define ADC_QUAR_COUNT                  0x00cu
#define ADC_QUAR_COUNT_COUNT_SHIFT      0u
#define ADC_QUAR_COUNT_COUNT_MASK       0x000001ffu
#define ADC_QUAR_COUNT_RESET            0x00000000u

/* Dispatch and watchdog settings */
#define ADC_STARVE_LIMIT                0x010u
#define ADC_STARVE_LIMIT_LIMIT_SHIFT    0u
#define ADC_STARVE_LIMIT_LIMIT_MASK     0x000000ffu
#define ADC_STARVE_LIMIT_RESET          0x00000008u

/* Watchdog limit in clock cycles, zero disables the watchdog */
#define ADC_WDOG_LIMIT                  0x014u
#define ADC_WDOG_LIMIT_LIMIT_SHIFT      0u
#define ADC_WDOG_LIMIT_LIMIT_MASK       0x000fffffu
#define ADC_WDOG_LIMIT_RESET            0x00010000u

/* Writing a thread number releases that quarantined thread, reads return zero */
#define ADC_QUAR_RELEASE                0x018u
#define ADC_QUAR_RELEASE_THREAD_SHIFT   0u
#define ADC_QUAR_RELEASE_THREAD_MASK    0x000000ffu
#define ADC_QUAR_RELEASE_RESET          0x00000000u

/* Build information */
#define ADC_BUILD                       0x01cu
#define ADC_BUILD_EGRESS_SHIFT          0u
#define ADC_BUILD_EGRESS_MASK           0x00000001u
#define ADC_BUILD_MAX_COPIES_SHIFT      8u
#define ADC_BUILD_MAX_COPIES_MASK       0x0000ff00u
#define ADC_BUILD_QUEUES_SHIFT          16u
#define ADC_BUILD_QUEUES_MASK           0xffff0000u
#define ADC_BUILD_RESET_INGRESS         0x00400100u
#define ADC_BUILD_RESET_EGRESS          0x01000801u

/* Interrupts, one status bit per error kind and one for log overflow */
#define ADC_IRQ_STATUS                  0x020u
#define ADC_IRQ_STATUS_ERR_SHIFT        0u
#define ADC_IRQ_STATUS_ERR_MASK         0x0000ffffu
#define ADC_IRQ_STATUS_LOG_OVERFLOW_SHIFT 16u
#define ADC_IRQ_STATUS_LOG_OVERFLOW_MASK  0x00010000u
#define ADC_IRQ_STATUS_RESET            0x00000000u
#define ADC_IRQ_ERR(kind)               (1u << (kind))

#define ADC_IRQ_ENABLE                  0x024u
#define ADC_IRQ_ENABLE_MASK             0x0001ffffu
#define ADC_IRQ_ENABLE_RESET            0x00000000u

/* Error log, read the head entry and then write ERRLOG_POP to remove it */
#define ADC_ERRLOG_DATA                 0x028u
#define ADC_ERRLOG_DATA_AUX_SHIFT       0u
#define ADC_ERRLOG_DATA_AUX_MASK        0x0000ffffu
#define ADC_ERRLOG_DATA_THREAD_SHIFT    16u
#define ADC_ERRLOG_DATA_THREAD_MASK     0x00ff0000u
#define ADC_ERRLOG_DATA_KIND_SHIFT      28u
#define ADC_ERRLOG_DATA_KIND_MASK       0xf0000000u
#define ADC_ERRLOG_DATA_RESET           0x00000000u

#define ADC_ERRLOG_POP                  0x02cu

#define ADC_ERRLOG_STATUS               0x030u
#define ADC_ERRLOG_STATUS_COUNT_SHIFT   0u
#define ADC_ERRLOG_STATUS_COUNT_MASK    0x0000003fu
#define ADC_ERRLOG_STATUS_OVERFLOW_SHIFT 8u
#define ADC_ERRLOG_STATUS_OVERFLOW_MASK 0x00000100u
#define ADC_ERRLOG_STATUS_RESET         0x00000000u
#define ADC_ERRLOG_DEPTH                32u

/* Thread masks, thread 32 * n + i at bit i of word n */
#define ADC_THREAD_WORDS                8u
#define ADC_THREAD_EN(n)                (0x040u + 4u * (n))
#define ADC_THREAD_EN_RESET             0xffffffffu
#define ADC_QUAR_STATUS(n)              (0x060u + 4u * (n))
#define ADC_QUAR_STATUS_RESET           0x00000000u

/* Counters, 32 bits, wrapping, writable */
#define ADC_CNT_DISPATCH_DATA           0x100u
#define ADC_CNT_DISPATCH_CTRL           0x104u
#define ADC_CNT_DISPATCH_TIMER          0x108u
#define ADC_CNT_REC(status)             (0x110u + 4u * (status))
#define ADC_CNT_REC_ENQUEUE             0x110u
#define ADC_CNT_REC_DROP                0x114u
#define ADC_CNT_REC_TIMEOUT             0x118u
#define ADC_CNT_REC_FLUSH               0x11cu
#define ADC_CNT_REC_MALFORMED           0x120u
#define ADC_CNT_RETAG                   0x130u
#define ADC_CNT_SEM_GRANT               0x134u
#define ADC_CNT_SEM_AUTO_RELEASE        0x138u
#define ADC_CNT_ERR(kind)               (0x140u + 4u * (kind))
#define ADC_CNT_RESET                   0x00000000u

/* Record status codes, as in the status field of an output record */
#define ADC_REC_ENQUEUE                 0u
#define ADC_REC_DROP                    1u
#define ADC_REC_DROP_TIMEOUT            2u
#define ADC_REC_DROP_FLUSH              3u
#define ADC_REC_DROP_MALFORMED          4u
#define ADC_REC_STATUS_KINDS            5u

/* Error kinds, as in ERRLOG_DATA.KIND, IRQ_STATUS and CNT_ERR */
#define ADC_ERR_DUPLICATE               0u
#define ADC_ERR_LATE                    1u
#define ADC_ERR_UNKNOWN                 2u
#define ADC_ERR_WRONG_PORT              3u
#define ADC_ERR_MALFORMED               4u
#define ADC_ERR_TIMEOUT                 5u
#define ADC_ERR_PARITY_DOMAIN           6u
#define ADC_ERR_PARITY_RECORD           7u
#define ADC_ERR_PARITY_CONTEXT          8u
#define ADC_ERR_TAIL                    9u
#define ADC_ERR_PARITY_SEM              10u
#define ADC_ERR_SEM_THREAD              11u
#define ADC_ERR_SEM_STALE               12u
#define ADC_ERR_SEM_REQUEST             13u
#define ADC_ERR_SEM_REVOKE              14u
#define ADC_ERR_FLUSH                   15u
#define ADC_ERR_KINDS                   16u

#endif /* ADC_REGS_H */
