# the home node takes the FAU's flow settings with its own top, file list and macros
export DESIGN_NAME ?= fau_home_top
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export VERILOG_FILES = $(addprefix $(FAU_ROOT)/,$(filter %.sv,$(shell cat $(FAU_ROOT)/rtl/fau_home.f)))
FAU_MACROS = fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64
