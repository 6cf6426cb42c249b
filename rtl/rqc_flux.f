rtl/rqc_clock_gate.v
rtl/rqc_ram_sp.v
rtl/rqc_flux_section.v
rtl/rqc_flux_filter.v
rtl/rqc_flux_channel.v
rtl/rqc_flux.v
