# Unit tests of the arithmetic blocks, RAM wrappers and derotators

COMMON_DIR := dv/unit/common
COMMON_BUILD := $(BUILD)/common
COMMON_VFLAGS := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique \
  -CFLAGS "-std=c++17 -I$(CURDIR)/$(COMMON_DIR)" -MAKEFLAGS OPT_FAST=-O2
COMMON_RUN := +verilator+rand+reset+2
COMMON_CORDIC := rtl/jdb_cordic_pkg.sv rtl/jdb_cordic_stage.sv rtl/jdb_cordic_chain.sv
COMMON_RTL := rtl/jdb_pkg.sv $(COMMON_CORDIC) rtl/jdb_cordic_rot.sv
COMMON_TESTS :=

# common_model(name, top, sources, harness, extra verilator flags)
define common_model
COMMON_TESTS += $(1)
$(COMMON_BUILD)/$(1)/Vtb: $(3) $(COMMON_DIR)/$(strip $(4)) $(COMMON_DIR)/tb_common.h $$(COV_DEPS)
	@mkdir -p $(COMMON_BUILD)/$(1)
	$(VERILATOR) $(COMMON_VFLAGS) $(5) -Mdir $(COMMON_BUILD)/$(1) --top-module $(2) $$(call cov_flags,$(2)) \
	  $(3) $(COMMON_DIR)/$(strip $(4)) -o Vtb > $(COMMON_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -30 $(COMMON_BUILD)/$(1)/build.log; exit 1; }
endef

$(eval $(call common_model,cmult,jdb_cmult,rtl/jdb_cmult.sv,tb_cmult.cpp,))
$(eval $(call common_model,cmult_narrow,jdb_cmult,rtl/jdb_cmult.sv,tb_cmult.cpp,\
  -GA_W=16 -GB_W=18 -GOUT_W=16 -GSHIFT=15 -CFLAGS "-DA_W=16 -DB_W=18 -DOUT_W=16 -DSHIFT=15"))

$(eval $(call common_model,cordic_rot,jdb_cordic_rot,$(COMMON_CORDIC) rtl/jdb_cordic_rot.sv,\
  tb_cordic_rot.cpp,))
$(eval $(call common_model,cordic_rot_20,jdb_cordic_rot,$(COMMON_CORDIC) rtl/jdb_cordic_rot.sv,\
  tb_cordic_rot.cpp,-GWIDTH=16 -GANGLE_W=20 -GITER=18 -CFLAGS "-DWIDTH=16 -DANGLE_W=20 -DITER=18"))

$(eval $(call common_model,cordic_vec,jdb_cordic_vec,$(COMMON_CORDIC) rtl/jdb_cordic_vec.sv,\
  tb_cordic_vec.cpp,))
$(eval $(call common_model,cordic_vec_20,jdb_cordic_vec,$(COMMON_CORDIC) rtl/jdb_cordic_vec.sv,\
  tb_cordic_vec.cpp,-GWIDTH=24 -GANGLE_W=20 -GITER=20 -CFLAGS "-DWIDTH=24 -DANGLE_W=20 -DITER=20"))

$(eval $(call common_model,recip,jdb_recip,rtl/jdb_recip_seed_pkg.sv rtl/jdb_recip.sv,\
  tb_recip.cpp,))

$(eval $(call common_model,derotator,jdb_derotator,$(COMMON_RTL) rtl/jdb_derotator.sv,\
  tb_derotator.cpp,))

$(eval $(call common_model,eq_derot,jdb_eq_derot,$(COMMON_RTL) rtl/jdb_eq_derot.sv,\
  tb_eq_derot.cpp,))

# ram_case(name, top, width, depth, extra flags)
define ram_case
$(call common_model,$(1),$(2),$(COMMON_DIR)/fakeram_models.sv rtl/$(2).sv,tb_ram.cpp,\
  -Wno-DECLFILENAME -Wno-MULTITOP -GWIDTH=$(3) -GDEPTH=$(4) $(5) \
  -CFLAGS "-DWIDTH=$(3) -DDEPTH=$(4) $(if $(findstring rf_,$(2)),-DRF_1R1W) \
  $(if $(5),-DJDB_ASAP7_MACROS)")
endef

$(eval $(call ram_case,ram_flops,jdb_ram_sp,36,4096,))
$(eval $(call ram_case,ram_deep,jdb_ram_sp,50,2500,+define+JDB_ASAP7_MACROS))
$(eval $(call ram_case,ram_shallow,jdb_ram_sp,40,200,+define+JDB_ASAP7_MACROS))
$(eval $(call ram_case,rf_flops,jdb_rf_1r1w,40,128,))
$(eval $(call ram_case,rf_deep,jdb_rf_1r1w,64,200,+define+JDB_ASAP7_MACROS))
$(eval $(call ram_case,rf_shallow,jdb_rf_1r1w,48,64,+define+JDB_ASAP7_MACROS))

.PHONY: test-common
test-common: $(foreach t,$(COMMON_TESTS),$(COMMON_BUILD)/$(t)/Vtb)
	@status=0; \
	for t in $(COMMON_TESTS); do \
	  $(COMMON_BUILD)/$$t/Vtb $(COMMON_RUN) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "test-common: PASS"; else echo "test-common: FAIL"; fi; \
	exit $$status
