# UNIT SOURCES AND SIZES
# A unit's top is jh_NAME from rtl/NAME/NAME.f unless its list is named here.
# A unit past 40,000 cells may be laid out at a reduced size, set by the
# parameters of its own top, never by another file.
PNR_LIST_hold = rtl/sob/sob.f

# The soft-bit buffer keeps 128 of its 1,024 pages, so its banks take 16 of
# the 128 large RAM macros.
PNR_PARAMS_out = NUM_PAGES=128

# Select, the search, the hold buffers and the loops keep one of their eight
# pipes of eight contexts. The hold buffers are about 31,000 cells whole, but
# their 512 register files left global routing 14,892 tracks short at 45%
# utilization, so they take one pipe and 64 macros.
PNR_PARAMS_select = PIPES=1
PNR_PARAMS_sob = PIPES=1
PNR_PARAMS_hold = PIPES=1
PNR_PARAMS_loops = PIPES=1

# The channelizer's check takes longer than the default half hour. An
# undecided check fails the unit.
PNR_EQ_WALL_S_chan = 3600
