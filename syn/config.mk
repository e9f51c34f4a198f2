# Yellowlegs-TOE on ASAP7

include $(dir $(DESIGN_CONFIG))common.mk

export DESIGN_NAME = yl_toe

export WORK_HOME ?= $(REPO_ROOT)/build/syn
export NUM_CORES ?= $(shell nproc)

export SDC_FILE = $(REPO_ROOT)/syn/constraint.sdc
