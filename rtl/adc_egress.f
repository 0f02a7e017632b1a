+incdir+.
+define+ADC_EGRESS
-F adc_common.f
