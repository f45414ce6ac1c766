# Units laid out in pieces
#
# A unit past 40,000 cells is laid out as its listed submodules and the rest
# of the unit, each piece from the same configuration and constraints.

PNR_SPLIT_brk_track = brk_track_angle brk_track_cfar
PNR_SPLIT_brk_rfft  = brk_fft_sdf
PNR_SPLIT_brk_stft  = brk_fft_sdf

# The angle piece of the large build is itself past 40,000 cells, so its two
# exact squares are laid out apart. That of the small build has 38,644 cells
# and stays whole. The loop variable build names the build in the layout list.
PNR_SPLIT_brk_track_angle = $(if $(filter small,$(BUILD) $(build)),,brk_track_square)
