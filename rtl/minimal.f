// Minimal build: kp_top with ENABLE_WAVE, ENABLE_PSD_MAP and ENABLE_COINC at 0,
// set by the Makefile
-f rtl/design.f
