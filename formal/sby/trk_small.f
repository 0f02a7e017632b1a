+define+SYNTHESIS
+define+ADC_NUM_CORES=2
+define+ADC_THREADS_PER_CORE=2
+define+ADC_NUM_DOMAINS=4
+define+ADC_NUM_SEMS=4
