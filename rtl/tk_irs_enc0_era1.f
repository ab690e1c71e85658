// =============================================================================
// tk_irs_enc0_era1.f : source list, encoder off, erasures on
// =============================================================================
+incdir+rtl
+define+TK_ENCODER_EN=0
+define+TK_ERASURE_EN=1
-f rtl/tk_irs.f
