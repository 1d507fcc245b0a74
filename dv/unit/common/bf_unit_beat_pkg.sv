// Pipeline beat helpers of the unit testbenches
package bf_unit_beat_pkg;
  import bf_pkg::*;

  // Management request with every other field zero
  function automatic beat_t mgmt_request(input table_e table_id, input mgmt_op_e op,
                                         input int index, input logic [MgmtDataW-1:0] data);
    beat_t beat;
    beat               = '0;
    beat.mgmt_valid    = 1'b1;
    beat.mgmt.table_id = table_id;
    beat.mgmt.op       = op;
    beat.mgmt.index    = MgmtIndexW'(index);
    beat.mgmt.data     = data;
    return beat;
  endfunction

endpackage
