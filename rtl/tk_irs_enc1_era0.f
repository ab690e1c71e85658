// =============================================================================
// tk_irs_enc1_era0.f : source list, encoder on, erasures off
// =============================================================================
+incdir+rtl
+define+TK_ENCODER_EN=1
+define+TK_ERASURE_EN=0
-f rtl/tk_irs.f
