# =============================================================================
# macros.mk : ASAP7 RAM macros behind the RAM wrappers
# =============================================================================

# The wrappers place these for arrays over 4,096 bits. Their simulation
# models under rtl/common/asap7 are left out of every synthesis file list,
# so the flow sees each macro as a library cell.
SYN_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
             fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
SYN_MODELS = rtl/common/asap7/%

export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
