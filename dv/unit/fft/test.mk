# FFT unit test: numpy.fft against the Verilated jdb_fft, and every twiddle multiplier against
# a full-circle table. Run from the repository root.

FFT_BUILD := build/fft
FFT_DIR := dv/unit/fft
FFT_VERILATOR ?= verilator
FFT_PYTHON ?= python3
FFT_RTL := rtl/jdb_pkg.sv rtl/jdb_fft_pkg.sv rtl/jdb_twiddle_pkg.sv rtl/jdb_ram_sp.sv \
  rtl/jdb_fft_delay.sv rtl/jdb_fft_stage0.sv rtl/jdb_fft_stage.sv rtl/jdb_fft_twiddle.sv \
  rtl/jdb_fft_tagq.sv rtl/jdb_fft.sv
FFT_VFLAGS := --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
  -Wall dv/unit/common/lint.vlt -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O2

$(FFT_BUILD)/obj/Vjdb_fft $(FFT_BUILD)/twiddle/Vtb_twiddle: $(COV_DEPS)
$(FFT_BUILD)/obj/Vjdb_fft: $(FFT_RTL) $(FFT_DIR)/tb_fft.cpp
	@mkdir -p $(FFT_BUILD)/obj
	$(FFT_VERILATOR) $(FFT_VFLAGS) $(call cov_flags,jdb_fft) -Mdir $(FFT_BUILD)/obj --top-module jdb_fft \
	  $(FFT_RTL) $(FFT_DIR)/tb_fft.cpp > $(FFT_BUILD)/build.log 2>&1 \
	  || { tail -30 $(FFT_BUILD)/build.log; exit 1; }

FFT_TWIDDLE_RTL := rtl/jdb_pkg.sv rtl/jdb_fft_pkg.sv rtl/jdb_twiddle_pkg.sv \
  rtl/jdb_fft_twiddle.sv $(FFT_DIR)/tb_twiddle.sv

$(FFT_BUILD)/twiddle/Vtb_twiddle: $(FFT_TWIDDLE_RTL) $(FFT_DIR)/tb_twiddle.cpp
	@mkdir -p $(FFT_BUILD)/twiddle
	$(FFT_VERILATOR) $(FFT_VFLAGS) $(call cov_flags,tb_twiddle) -Mdir $(FFT_BUILD)/twiddle --top-module tb_twiddle \
	  $(FFT_TWIDDLE_RTL) $(FFT_DIR)/tb_twiddle.cpp > $(FFT_BUILD)/twiddle_build.log 2>&1 \
	  || { tail -30 $(FFT_BUILD)/twiddle_build.log; exit 1; }

.PHONY: test-fft
test-fft: $(FFT_BUILD)/obj/Vjdb_fft $(FFT_BUILD)/twiddle/Vtb_twiddle
	$(FFT_PYTHON) scripts/gen_twiddle.py --check
	$(FFT_PYTHON) $(FFT_DIR)/fft_test.py gen --dir $(FFT_BUILD)
	$(FFT_BUILD)/obj/Vjdb_fft $(FFT_BUILD)/stim.txt $(FFT_BUILD)/out.txt +verilator+rand+reset+2
	$(FFT_PYTHON) $(FFT_DIR)/fft_test.py check --dir $(FFT_BUILD)
	$(FFT_PYTHON) $(FFT_DIR)/twiddle_test.py gen --dir $(FFT_BUILD)
	$(FFT_BUILD)/twiddle/Vtb_twiddle $(FFT_BUILD)/twiddle_stim.txt $(FFT_BUILD)/twiddle_out.txt \
	  +verilator+rand+reset+2
	$(FFT_PYTHON) $(FFT_DIR)/twiddle_test.py check --dir $(FFT_BUILD)
