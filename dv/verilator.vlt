`verilator_config

// Modules instanced many times with one set of parameters stay classes of
// their own, so their C++ is compiled once rather than once per instance.
// Inlined, the sixteen flux filters alone made most of the top-level model
// and its build took several times as long.
no_inline -module "rqc_flux_filter"
no_inline -module "rqc_flux_section"
no_inline -module "rqc_calib_filter_channel"
no_inline -module "rqc_event_queue"
no_inline -module "rqc_arm_stage"
