# Coverage instrumentation of every simulation build

COV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV_FILES := $(COV_ROOT)/dv/cover/jdb_cov_dump.sv $(sort $(wildcard $(COV_ROOT)/dv/cover/jdb_cover_*.sv))
COV_DEPS := $(COV_FILES) $(COV_ROOT)/dv/cover/jdb_cov_dump.cpp $(COV_ROOT)/dv/cover/cover.mk

# COVERAGE=0 leaves the instrumentation out, for runs that need no data (mutants)
COVERAGE ?= 1

# cov_flags(top): line, branch and cover-property points, and the writer bound into top
cov_flags = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user +define+JDB_COV_TOP=$(strip $(1)) \
  $(COV_FILES) $(COV_ROOT)/dv/cover/jdb_cov_dump.cpp)
