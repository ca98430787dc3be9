// Full build: kp_top at its default parameters
-f rtl/design.f
