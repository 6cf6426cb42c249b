TESTS += wrappers
wrappers_TOP := rqc_wrappers_tb
wrappers_FILES := rtl/common.f dv/tests/wrappers/tb.f
wrappers_MODULE := test_wrappers

TESTS += wrappers_macros
wrappers_macros_TOP := rqc_wrappers_tb
wrappers_macros_FILES := rtl/common.f dv/macros/macros.f dv/tests/wrappers/tb.f
wrappers_macros_MODULE := test_wrappers
wrappers_macros_DEFINES := RQC_RAM_MACROS

# The delta order of the gated clock is only visible in a four-state run
TESTS += wrappers_x_start
wrappers_x_start_TOP := rqc_wrappers_tb
wrappers_x_start_FILES := rtl/common.f dv/tests/wrappers/tb.f
wrappers_x_start_MODULE := test_wrappers
wrappers_x_start_START := x
