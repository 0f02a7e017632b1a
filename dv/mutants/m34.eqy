# m34: the reset value of the semaphore of a failed sequence-number read
[gold]
plugin -i slang
read_slang -D SYNTHESIS -I rtl rtl/adc_pkg.sv rtl/adc_sem_pkg.sv rtl/adc_sem_log.sv --top adc_sem_log
prep -top adc_sem_log
async2sync

[gate]
plugin -i slang
read_slang -D SYNTHESIS -I rtl rtl/adc_pkg.sv rtl/adc_sem_pkg.sv build/mutants/m34/rtl/adc_sem_log.sv --top adc_sem_log
prep -top adc_sem_log
async2sync

# Only the reset value differs, and the register is read only while one of its two valid
# flags, reset to zero, is set, which first happens after the register was loaded. The flags
# stay unmatched too, so that one partition holds all three registers.
[match adc_sem_log]
gold-nomatch seq_fail_sem_q
gold-nomatch seq_fail_q
gold-nomatch seq_fail_own_q
gate-nomatch seq_fail_sem_q
gate-nomatch seq_fail_q
gate-nomatch seq_fail_own_q

[strategy sat]
use sat
depth 2
