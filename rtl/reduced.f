+define+MDK_REDUCED
-f rtl/full.f
