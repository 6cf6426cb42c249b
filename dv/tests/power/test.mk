TESTS += power
power_TOP := rqc_power
power_FILES := rtl/rqc_power.f dv/checkers/rqc_power_chk.sv
power_MODULE := test_power
