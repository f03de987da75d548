# Macros of the ASAP7 reference flow, for the layout configuration
#
# The one-port RAM wrapper can map onto every fakeram7 macro of the platform, and the two-port
# wrapper onto the three register-file macros. Every one is listed, so that a wrapper instance can
# change its macro without a change here.

FAKERAM7_NAMES = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39
MACRO_NAMES = $(FAKERAM7_NAMES) fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Keep 10 um beside each macro. Every macro has all its pins on its left edge at a pitch of 0.144 um
# (212 on fakeregfile_128x64), and with 2 um the router could not bring them out between a macro
# and its neighbour.
export MACRO_PLACE_HALO = 10 2
