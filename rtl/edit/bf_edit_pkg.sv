// Types of the edit unit
package bf_edit_pkg;

  typedef enum logic [1:0] {
    SPLICE_NONE   = 2'd0,
    SPLICE_INSERT = 2'd1,
    SPLICE_REMOVE = 2'd2
  } edit_splice_e;

  // Edit reports of one frame, bit k counting in code CNT_EDIT_TAG_INSERT + k
  localparam int EditCodes = 5;
  localparam int EditTagInsert = 0;
  localparam int EditTagStrip = 1;
  localparam int EditRtagInsert = 2;
  localparam int EditRtagStrip = 3;
  localparam int EditTagRewrite = 4;

endpackage
