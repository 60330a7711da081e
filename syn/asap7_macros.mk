# ASAP7 memory macros behind the RAM wrappers

ASAP7_MACROS = fakeram7_256x256 \
               fakeram7_64x256 \
               fakeram7_128x64 \
               fakeram7_256x32 \
               fakeregfile_128x64 \
               fakeregfile_64x64 \
               fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(ASAP7_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ASAP7_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
