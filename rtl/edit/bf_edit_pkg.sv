// Types of the edit unit
package bf_edit_pkg;

  typedef enum logic [1:0] {
    SPLICE_NONE   = 2'd0,
    SPLICE_INSERT = 2'd1,
    SPLICE_REMOVE = 2'd2
  } edit_splice_e;

endpackage
