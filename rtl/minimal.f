// Minimal build: kp_top with ENABLE_WAVE, ENABLE_PSD_MAP, ENABLE_COINC and
// ENABLE_FIT at 0, set by the Makefile
-f rtl/design.f
