// Statistics events into the ordered queue in front of the statistics banks.
interface sgn_stat_if;
  import sgn_pkg::*;

  logic valid;
  logic ready;
  stat_kind_e kind;
  logic [PORT_W-1:0] port;
  logic [LOCAL_W-1:0] local_index;
  delta_t delta;  // STAT_FLUSH and STAT_READ

  // STAT_READ answers in queue order.
  logic rsp_valid;
  stat_word_t rsp_data;

  modport source(output valid, kind, port, local_index, delta, input ready, rsp_valid, rsp_data);
  modport sink(input valid, kind, port, local_index, delta, output ready, rsp_valid, rsp_data);
  modport monitor(input valid, kind, port, local_index, delta, ready, rsp_valid, rsp_data);
endinterface
