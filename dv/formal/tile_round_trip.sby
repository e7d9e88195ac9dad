[tasks]
width4
width5
width8
y10
uv10

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
width4: read_slang -DFORMAL -DSKF_NO_ASSERT -G Width=4 fv_tile_round_trip.sv --top fv_tile_round_trip
width5: read_slang -DFORMAL -DSKF_NO_ASSERT -G Width=5 fv_tile_round_trip.sv --top fv_tile_round_trip
width8: read_slang -DFORMAL -DSKF_NO_ASSERT -G Width=8 fv_tile_round_trip.sv --top fv_tile_round_trip
y10: read_slang -DFORMAL -DSKF_NO_ASSERT -G Width=10 -G LowW=6 fv_tile_round_trip.sv --top fv_tile_round_trip
uv10: read_slang -DFORMAL -DSKF_NO_ASSERT -G Width=10 -G Channels=2 -G LowW=6 fv_tile_round_trip.sv --top fv_tile_round_trip
prep -top fv_tile_round_trip

[files]
fv_tile_round_trip.sv
