// Functional-port model of the ROMs and CAMs, idle unless a task drives it.
// A task drives its access after a rising edge, the next edge takes it, and
// the result is sampled at the falling edge after that. Instances are
// numbered as in the C model, ROMs 0 and 1 and CAMs 2 to 5.

logic [NumRoms-1:0] rc_fn_rom_en = '0;
logic [NumRoms-1:0][abr_romcam_pkg::RomAddrW-1:0] rc_fn_rom_addr = '0;
logic [NumCams-1:0] rc_fn_cam_we = '0;
logic [NumCams-1:0][abr_romcam_pkg::CamEntryW-1:0] rc_fn_cam_wentry = '0;
logic [NumCams-1:0][abr_romcam_pkg::CamBits-1:0] rc_fn_cam_wdata = '0;
logic [NumCams-1:0] rc_fn_cam_wvalid = '0;
logic [NumCams-1:0] rc_fn_cam_find = '0;
logic [NumCams-1:0][abr_romcam_pkg::CamBits-1:0] rc_fn_cam_key = '0;

function automatic logic [63:0] rc_fn_rom_rdata(input int inst);
  return 64'(rom_rdata[inst]);
endfunction

function automatic logic [63:0] rc_fn_cam_match(input int inst);
  return 64'(cam_match[inst-NumRoms]);
endfunction

task automatic rc_fn_rom_read(input int inst, input int addr, output logic [63:0] data);
  @(posedge clk);
  rc_fn_rom_en[inst]   <= 1'b1;
  rc_fn_rom_addr[inst] <= addr;
  @(posedge clk);
  rc_fn_rom_en[inst] <= 1'b0;
  @(negedge clk);
  data = rc_fn_rom_rdata(inst);
endtask

task automatic rc_fn_cam_write(input int inst, input int entry, input logic [47:0] data,
                               input bit valid);
  int port;
  port = inst - NumRoms;
  @(posedge clk);
  rc_fn_cam_we[port]     <= 1'b1;
  rc_fn_cam_wentry[port] <= entry;
  rc_fn_cam_wdata[port]  <= data;
  rc_fn_cam_wvalid[port] <= valid;
  @(posedge clk);
  rc_fn_cam_we[port] <= 1'b0;
  @(negedge clk);
endtask

task automatic rc_fn_cam_search(input int inst, input logic [47:0] key, output logic [63:0] match);
  int port;
  port = inst - NumRoms;
  @(posedge clk);
  rc_fn_cam_find[port] <= 1'b1;
  rc_fn_cam_key[port]  <= key;
  @(posedge clk);
  rc_fn_cam_find[port] <= 1'b0;
  @(negedge clk);
  match = rc_fn_cam_match(inst);
endtask

// A write and a search of one CAM in the same cycle
task automatic rc_fn_cam_write_search(input int inst, input int entry, input logic [47:0] data,
                                      input bit valid, input logic [47:0] key,
                                      output logic [63:0] match);
  int port;
  port = inst - NumRoms;
  @(posedge clk);
  rc_fn_cam_we[port]     <= 1'b1;
  rc_fn_cam_wentry[port] <= entry;
  rc_fn_cam_wdata[port]  <= data;
  rc_fn_cam_wvalid[port] <= valid;
  rc_fn_cam_find[port]   <= 1'b1;
  rc_fn_cam_key[port]    <= key;
  @(posedge clk);
  rc_fn_cam_we[port]   <= 1'b0;
  rc_fn_cam_find[port] <= 1'b0;
  @(negedge clk);
  match = rc_fn_cam_match(inst);
endtask
