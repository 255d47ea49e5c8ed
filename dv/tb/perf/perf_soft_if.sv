// Soft output stream of ekt_top, as the performance testbench sees it

interface perf_soft_if;
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
  logic [ 31:0] tuser;
endinterface
