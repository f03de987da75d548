# Macros of the ASAP7 reference flow, for the layout configuration
#
# The scratchpad banks use fakeram7_2048x39. The drain checker's hold buffer uses
# fakeregfile_64x64 and the pooling line buffer fakeregfile_128x64. The two-port RAM wrapper maps
# an instance of 32 words or fewer onto fakeregfile_32x46.

MACRO_NAMES = fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Keep 10 um beside each macro. Every macro has all its pins on its left edge at a pitch of 0.144 um
# (212 on fakeregfile_128x64), and with 2 um the router could not bring them out between a macro
# and its neighbour.
export MACRO_PLACE_HALO = 10 2
