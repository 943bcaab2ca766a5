[tasks]
prove_rmw rmw prove
prove_plain plain prove
cover_rmw rmw cover
cover_plain plain cover
wait_rmw rmw_wait prove
wait_plain plain_wait prove
wait_cover_rmw rmw_wait cover
wait_cover_plain plain_wait cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
rmw: read_slang -D FORMAL --top sq_formal_updq -G Rmw=1 sq_pkg.sv sq_formal_pkg.sv sq_pred_updq.sv sq_formal_updq_env.sv sq_formal_updq.sv
plain: read_slang -D FORMAL --top sq_formal_updq -G Rmw=0 sq_pkg.sv sq_formal_pkg.sv sq_pred_updq.sv sq_formal_updq_env.sv sq_formal_updq.sv
rmw: prep -top sq_formal_updq
plain: prep -top sq_formal_updq
rmw_wait: read_slang -D FORMAL --top sq_formal_updq_wait -G Rmw=1 -G Depth=3 sq_pkg.sv sq_formal_pkg.sv sq_pred_updq.sv sq_formal_updq_env.sv sq_formal_updq_wait.sv
plain_wait: read_slang -D FORMAL --top sq_formal_updq_wait -G Rmw=0 -G Depth=3 sq_pkg.sv sq_formal_pkg.sv sq_pred_updq.sv sq_formal_updq_env.sv sq_formal_updq_wait.sv
rmw_wait: prep -top sq_formal_updq_wait
plain_wait: prep -top sq_formal_updq_wait

[files]
rtl/sq_pkg.sv
rtl/sq_pred_updq.sv
sq_formal_pkg.sv
sq_formal_updq_env.sv
sq_formal_updq.sv
sq_formal_updq_wait.sv
