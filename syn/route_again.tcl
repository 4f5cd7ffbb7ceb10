# ROUTE AGAIN
# A route that leaves violations at the pin columns of the macros is taken up again, because a
# further call of the router starts from its wires and clears knots that the first call gives up on.
for {set call 1} {$call <= 3 && [detailed_route_num_drvs] > 0} {incr call} {
  detailed_route {*}$::all_args
}
