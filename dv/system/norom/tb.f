+define+SM_CONFIG_NOROM
-f dv/tb/tb.f
