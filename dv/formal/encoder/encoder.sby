[tasks]
proof
reach

[options]
proof: mode prove
proof: depth 8
reach: mode cover
reach: depth 25

[engines]
smtbmc yices

[script]
proof: read_slang -D SYNTHESIS bfs_pkg.sv bfs_rs_encoder.sv bfs_repair_ctrl.sv bfs_puf_voter.sv bfs_puf_reader.sv bfs_entropy_draw.sv bfs_puf_ctrl.sv encoder_formal.sv --top bfs_encoder_formal
reach: read_slang -D SYNTHESIS -D REACH bfs_pkg.sv bfs_rs_encoder.sv bfs_repair_ctrl.sv bfs_puf_voter.sv bfs_puf_reader.sv bfs_entropy_draw.sv bfs_puf_ctrl.sv encoder_formal.sv --top bfs_encoder_formal
prep -top bfs_encoder_formal
# one clock, so the asynchronous reset is checked at the clock edge
async2sync

[files]
../../../rtl/bfs_pkg.sv
../../../rtl/bfs_rs_encoder.sv
../../../rtl/bfs_repair_ctrl.sv
../../../rtl/bfs_puf_voter.sv
../../../rtl/bfs_puf_reader.sv
../../../rtl/bfs_entropy_draw.sv
../../../rtl/bfs_puf_ctrl.sv
encoder_formal.sv
