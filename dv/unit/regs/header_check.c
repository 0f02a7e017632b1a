/* Prints the register list of the software header in the register testbench's format */
#include <stdio.h>
#include <string.h>

#include "adc_regs.h"

static void print_reset(const char *name, unsigned offset, unsigned reset)
{
    printf("reg %s 0x%03x 0x%08x\n", name, offset, reset);
}

static void print_no_reset(const char *name, unsigned offset)
{
    printf("reg %s 0x%03x -\n", name, offset);
}

int main(int argc, char **argv)
{
    static const char *const record_names[] = {"ENQUEUE", "DROP", "TIMEOUT", "FLUSH",
                                               "MALFORMED"};
    static const unsigned record_offsets[] = {ADC_CNT_REC_ENQUEUE, ADC_CNT_REC_DROP,
                                              ADC_CNT_REC_TIMEOUT, ADC_CNT_REC_FLUSH,
                                              ADC_CNT_REC_MALFORMED};
    char name[32];
    unsigned i;
    int egress;

    if (argc != 2 || (strcmp(argv[1], "ingress") != 0 && strcmp(argv[1], "egress") != 0)) {
        fprintf(stderr, "usage: %s ingress|egress\n", argv[0]);
        return 2;
    }
    egress = strcmp(argv[1], "egress") == 0;

    print_reset("CTRL", ADC_CTRL, ADC_CTRL_RESET);
    print_reset("STATUS", ADC_STATUS, ADC_STATUS_RESET);
    print_no_reset("THREADS", ADC_THREADS);
    print_reset("QUAR_COUNT", ADC_QUAR_COUNT, ADC_QUAR_COUNT_RESET);
    print_reset("STARVE_LIMIT", ADC_STARVE_LIMIT, ADC_STARVE_LIMIT_RESET);
    print_reset("WDOG_LIMIT", ADC_WDOG_LIMIT, ADC_WDOG_LIMIT_RESET);
    print_reset("QUAR_RELEASE", ADC_QUAR_RELEASE, ADC_QUAR_RELEASE_RESET);
    print_reset("BUILD", ADC_BUILD, egress ? ADC_BUILD_RESET_EGRESS : ADC_BUILD_RESET_INGRESS);
    print_reset("IRQ_STATUS", ADC_IRQ_STATUS, ADC_IRQ_STATUS_RESET);
    print_reset("IRQ_ENABLE", ADC_IRQ_ENABLE, ADC_IRQ_ENABLE_RESET);
    print_reset("ERRLOG_DATA", ADC_ERRLOG_DATA, ADC_ERRLOG_DATA_RESET);
    print_no_reset("ERRLOG_POP", ADC_ERRLOG_POP);
    print_reset("ERRLOG_STATUS", ADC_ERRLOG_STATUS, ADC_ERRLOG_STATUS_RESET);

    for (i = 0; i < ADC_THREAD_WORDS; i++) {
        snprintf(name, sizeof(name), "THREAD_EN%u", i);
        print_reset(name, ADC_THREAD_EN(i), ADC_THREAD_EN_RESET);
    }
    for (i = 0; i < ADC_THREAD_WORDS; i++) {
        snprintf(name, sizeof(name), "QUAR_STATUS%u", i);
        print_reset(name, ADC_QUAR_STATUS(i), ADC_QUAR_STATUS_RESET);
    }

    print_reset("CNT_DISPATCH_DATA", ADC_CNT_DISPATCH_DATA, ADC_CNT_RESET);
    print_reset("CNT_DISPATCH_CTRL", ADC_CNT_DISPATCH_CTRL, ADC_CNT_RESET);
    print_reset("CNT_DISPATCH_TIMER", ADC_CNT_DISPATCH_TIMER, ADC_CNT_RESET);
    for (i = 0; i < ADC_REC_STATUS_KINDS; i++) {
        snprintf(name, sizeof(name), "CNT_REC_%s", record_names[i]);
        if (ADC_CNT_REC(i) != record_offsets[i]) {
            fprintf(stderr, "%s: ADC_CNT_REC(%u) disagrees with its named offset\n", argv[0], i);
            return 1;
        }
        print_reset(name, record_offsets[i], ADC_CNT_RESET);
    }
    print_reset("CNT_RETAG", ADC_CNT_RETAG, ADC_CNT_RESET);
    print_reset("CNT_SEM_GRANT", ADC_CNT_SEM_GRANT, ADC_CNT_RESET);
    print_reset("CNT_SEM_AUTO_RELEASE", ADC_CNT_SEM_AUTO_RELEASE, ADC_CNT_RESET);
    for (i = 0; i < ADC_ERR_KINDS; i++) {
        snprintf(name, sizeof(name), "CNT_ERR%u", i);
        print_reset(name, ADC_CNT_ERR(i), ADC_CNT_RESET);
    }
    return 0;
}
