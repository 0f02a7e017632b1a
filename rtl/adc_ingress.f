+incdir+.
-F adc_common.f
