// Beat qualifiers that the even lane's ingress passes to its partner in wide mode.
interface hdp_ingress_link_if;
  logic tvalid;  // the lane's s_axis_tvalid
  logic tdd;  // the lane's tdd_tx_on

  modport src(output tvalid, output tdd);
  modport dst(input tvalid, input tdd);
endinterface
