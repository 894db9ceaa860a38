rtl/fft/erd_fft_twiddle_rom.sv
rtl/fft/erd_fft_twiddle.sv
rtl/fft/erd_fft_lane.sv
rtl/fft/erd_fft_butterfly.sv
rtl/fft/erd_fft_defer.sv
rtl/fft/erd_fft_engine.sv
rtl/fft/erd_fft.sv
