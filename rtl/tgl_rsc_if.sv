// Rescore jobs handed from RE ingress to the iterative pass, and the end of their window reads.
interface tgl_rsc_if;
  import tgl_pkg::*;

  // Wrapping count of store REs, wide enough to order a full job table of full windows
  localparam int STORE_COUNT_W = $clog2(JOB_DEPTH * WINDOW_RES) + 1;

  logic                     valid;
  logic                     ready;
  logic [       SLOT_W-1:0] slot;
  logic [        TAG_W-1:0] tag;
  logic [        WIN_W-1:0] win_base;
  logic [          WIN_W:0] count;  // REs of the job, 1 to 2,048
  logic [      LAYER_W-1:0] layers;  // packing of s_apr and m_llr, checked against each entry
  mod_e                     modulation;
  logic [STORE_COUNT_W-1:0] store_mark;  // store REs of every earlier job
  logic                     done;  // the oldest handed job has issued its last window read

  modport source(
      output valid,
      output slot,
      output tag,
      output win_base,
      output count,
      output layers,
      output modulation,
      output store_mark,
      input ready,
      input done
  );
  modport sink(
      input valid,
      input slot,
      input tag,
      input win_base,
      input count,
      input layers,
      input modulation,
      input store_mark,
      output ready,
      output done
  );
endinterface
