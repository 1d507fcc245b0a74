// Queue heads, dequeue and reader hand-off of one egress port
interface bf_egress_if;
  import bf_pkg::*;

  // queue manager
  logic [NumClasses-1:0] head_valid;
  entry_t head [NumClasses];
  logic out_valid;
  logic out_preemptable;
  entry_t out_entry;
  host_entry_t out_host;

  // scheduler
  logic deq_valid;
  class_t deq_class;
  logic deq_preemptable;

  // egress reader
  logic [1:0] reader_idle;
  logic [1:0] copy_end;
  logic [1:0] copy_unknown_len;
  len_t [1:0] copy_len;
  logic [1:0] length_found;
  len_t [1:0] found_length;

  modport qm(output head_valid, head, out_valid, out_preemptable, out_entry, out_host,
             input deq_valid, deq_class, deq_preemptable);
  modport sched(input head_valid, head, reader_idle, copy_end, copy_unknown_len, copy_len,
                length_found, found_length, output deq_valid, deq_class, deq_preemptable);
  modport reader(input out_valid, out_preemptable, out_entry, out_host,
                 output reader_idle, copy_end, copy_unknown_len, copy_len, length_found,
                 found_length);
endinterface
