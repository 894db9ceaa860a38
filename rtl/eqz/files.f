rtl/eqz/erd_eqz_recip.sv
rtl/eqz/erd_eqz.sv
