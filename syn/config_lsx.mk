# OpenROAD flow set-up for the lsx build, the mem build's settings on the other top
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME = mq_decoder_lsx
MQ_LIST := $(shell cat $(MQ_ROOT)/rtl/mq_lsx.f)
