ASAP7_RAM_MACROS = \
	fakeram7_256x256 \
	fakeram7_64x256 \
	fakeram_256x128 \
	fakeram_256x64 \
	fakeram7_256x32 \
	fakeram7_2048x39 \
	fakeram7_128x64 \
	fakeregfile_128x64 \
	fakeregfile_64x64 \
	fakeregfile_32x46

ADDITIONAL_LEFS += $(foreach macro,$(ASAP7_RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
ADDITIONAL_LIBS += $(foreach macro,$(ASAP7_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
