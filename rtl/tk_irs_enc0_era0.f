// =============================================================================
// tk_irs_enc0_era0.f : source list, encoder off, erasures off
// =============================================================================
+incdir+rtl
+define+TK_ENCODER_EN=0
+define+TK_ERASURE_EN=0
-f rtl/tk_irs.f
