// -----------------------------------------------------------------------------
// tg_assert.svh : concurrent assertion macros
// -----------------------------------------------------------------------------

`ifndef TG_ASSERT_SVH
`define TG_ASSERT_SVH

// Assertions are compiled out for synthesis and for the elaboration check,
// because the synthesis front end reads only single-expression properties.
`ifndef SYNTHESIS

// property that must hold on every clock out of reset
`define TG_ASSERT(name_, prop_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) (prop_)) \
    else $error("%m: %s", `"name_`");

// antecedent implies consequent
`define TG_ASSERT_IMPL(name_, ante_, cons_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) (ante_) |-> (cons_)) \
    else $error("%m: %s", `"name_`");

// antecedent implies consequent one cycle later
`define TG_ASSERT_NEXT(name_, ante_, cons_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) (ante_) |=> (cons_)) \
    else $error("%m: %s", `"name_`");

// signal has no X or Z out of reset
`define TG_ASSERT_KNOWN(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) !$isunknown(sig_)) \
    else $error("%m: %s", `"name_`");

// signal holds its value while cond_ is true
`define TG_ASSERT_STABLE(name_, cond_, sig_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) \
    ((cond_) && $past(cond_)) |-> $stable(sig_)) \
    else $error("%m: %s", `"name_`");

// at most one bit set, written without $onehot0, which the formal front end
// does not read
`define TG_ASSERT_ONEHOT0(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: assert property (@(posedge clk_) disable iff (!(rst_n_)) \
    (((sig_) & ((sig_) - 1'b1)) == '0)) \
    else $error("%m: %s", `"name_`");

// elaboration-time parameter check
`define TG_ASSERT_INIT(name_, cond_) \
  initial begin : name_ \
    if (!(cond_)) $fatal(1, "%m: %s", `"name_`"); \
  end

`define TG_COVER(name_, prop_, clk_ = clk_i, rst_n_ = rst_ni) \
  name_: cover property (@(posedge clk_) disable iff (!(rst_n_)) (prop_));

`else

`define TG_ASSERT(name_, prop_, clk_ = clk_i, rst_n_ = rst_ni)
`define TG_ASSERT_IMPL(name_, ante_, cons_, clk_ = clk_i, rst_n_ = rst_ni)
`define TG_ASSERT_NEXT(name_, ante_, cons_, clk_ = clk_i, rst_n_ = rst_ni)
`define TG_ASSERT_KNOWN(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni)
`define TG_ASSERT_STABLE(name_, cond_, sig_, clk_ = clk_i, rst_n_ = rst_ni)
`define TG_ASSERT_ONEHOT0(name_, sig_, clk_ = clk_i, rst_n_ = rst_ni)
`define TG_ASSERT_INIT(name_, cond_)
`define TG_COVER(name_, prop_, clk_ = clk_i, rst_n_ = rst_ni)

`endif

`endif
