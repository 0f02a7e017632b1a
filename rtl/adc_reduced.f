+define+ADC_NUM_CORES=8
+define+ADC_THREADS_PER_CORE=4
+define+ADC_NUM_DOMAINS=256
+define+ADC_NUM_SEMS=8
