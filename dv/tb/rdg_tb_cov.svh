// =============================================================================
// rdg_tb_cov.svh : functional cover points of the random tests
// =============================================================================

class rdg_tb_cov;

  // Sampled values
  int code;
  int size_n;
  int frame_pos;
  int placement;
  int fault;
  int options;
  int angle_bin;
  int afe_fault;
  int start_phase;
  int scene;
  int mem_fault;
  int resp;
  int control;
  int round_kind;
  bit aw_wait;
  bit w_wait;
  bit rd_full;
  bit wr_full;
  bit access_at_release;
  bit setup_at_release;
  bit slave_error;
  bit start_phase_3;
  bit short_in_record;
  bit lost_in_record;
  bit drop;
  bit data_slverr;
  bit header_slverr;
  bit reset_apb;
  bit reset_axi;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  covergroup cg_job;
    cp_code : coverpoint code {
      bins done      = {8'h00};
      bins len       = {8'h01};
      bins angle     = {8'h02};
      bins speed     = {8'h03};
      bins demod     = {8'h04};
      bins band      = {8'h05};
      bins mask      = {8'h06};
      bins align     = {8'h07};
      bins too_small = {8'h08};
      bins overlap   = {8'h09};
      bins no_record = {8'h10};
      bins rec_len   = {8'h11};
      bins damaged   = {8'h12};
      bins frame     = {8'h18};
      bins slverr    = {8'h20};
      bins decerr    = {8'h21};
      bins abort     = {8'h30};
    }
    cp_size : coverpoint size_n {
      bins n64   = {64};
      bins n128  = {128};
      bins n256  = {256};
      bins n512  = {512};
      bins n1024 = {1024};
    }
    cp_frame : coverpoint frame_pos {
      bins single = {0};
      bins first  = {1};
      bins middle = {2};
      bins last   = {3};
    }
    cp_place : coverpoint placement {
      bins apart    = {0};
      bins adjacent = {1};
      bins top      = {2};
    }
    cp_options : coverpoint options {
      bins none  = {0};
      bins bmode = {1};
      bins cplx  = {2};
      bins both  = {3};
    }
    cp_angle : coverpoint angle_bin {
      bins steepest_negative = {0};
      bins negative          = {1};
      bins zero              = {2};
      bins positive          = {3};
      bins steepest_positive = {4};
    }
    x_size_frame  : cross cp_size, cp_frame;
    x_frame_opts  : cross cp_frame, cp_options;
    x_place_frame : cross cp_place, cp_frame;
  endgroup

  // ---------------------------------------------------------------------------
  // AFE scenarios
  // ---------------------------------------------------------------------------
  covergroup cg_afe;
    cp_fault : coverpoint afe_fault {
      bins clean       = {0};
      bins short_frame = {1};
      bins lost_sync   = {2};
      bins strobe_stop = {3};
      bins restart     = {4};
      bins overrange   = {5};
    }
    cp_phase : coverpoint start_phase {
      bins phase[] = {[0 : 3]};
    }
    cp_scene : coverpoint scene {
      bins quiet   = {0};
      bins noise   = {1};
      bins points  = {2};
      bins speckle = {3};
    }
    x_fault_phase : cross cp_fault, cp_phase;
  endgroup

  // ---------------------------------------------------------------------------
  // Memory faults and control
  // ---------------------------------------------------------------------------
  covergroup cg_mem;
    cp_client : coverpoint mem_fault {
      bins acq_data    = {1};
      bins acq_header  = {2};
      bins dma_read    = {3};
      bins dma_write   = {4};
      bins comp_read   = {5};
      bins comp_write  = {6};
      bins image_write = {7};
      bins status      = {8};
      bins fetch       = {9};
    }
    cp_resp : coverpoint resp {
      bins slverr = {2};
      bins decerr = {3};
    }
    x_client_resp : cross cp_client, cp_resp;
  endgroup

  covergroup cg_round;
    cp_control : coverpoint control {
      bins none         = {0};
      bins abort        = {1};
      bins reset        = {2};
      bins acq_writes   = {3};
      bins frame_writes = {4};
    }
    cp_kind : coverpoint round_kind {
      bins quiet     = {0};
      bins overlap   = {1};
      bins full_ring = {2};
    }
    x_control_kind : cross cp_control, cp_kind;
  endgroup

  // ---------------------------------------------------------------------------
  // Port events of the test plan, sampled every cycle
  // ---------------------------------------------------------------------------
  covergroup cg_ports;
    c_aw_wait           : coverpoint aw_wait {bins hit = {1};}
    c_w_wait            : coverpoint w_wait {bins hit = {1};}
    c_rd_full           : coverpoint rd_full {bins hit = {1};}
    c_wr_full           : coverpoint wr_full {bins hit = {1};}
    c_access_at_release : coverpoint access_at_release {bins hit = {1};}
    c_setup_at_release  : coverpoint setup_at_release {bins hit = {1};}
    c_slave_error       : coverpoint slave_error {bins hit = {1};}
  endgroup

  // ---------------------------------------------------------------------------
  // Acquisition and reset events of the test plan, sampled every cycle
  // ---------------------------------------------------------------------------
  covergroup cg_plan;
    c_start_phase_3   : coverpoint start_phase_3 {bins hit = {1};}
    c_short_in_record : coverpoint short_in_record {bins hit = {1};}
    c_lost_in_record  : coverpoint lost_in_record {bins hit = {1};}
    c_drop            : coverpoint drop {bins hit = {1};}
    c_data_slverr     : coverpoint data_slverr {bins hit = {1};}
    c_header_slverr   : coverpoint header_slverr {bins hit = {1};}
    c_reset_apb       : coverpoint reset_apb {bins hit = {1};}
    c_reset_axi       : coverpoint reset_axi {bins hit = {1};}
  endgroup

  function new();
    cg_ports = new();
    cg_job   = new();
    cg_afe   = new();
    cg_mem   = new();
    cg_round = new();
    cg_plan  = new();
  endfunction

  function void sample_ports(bit aw_held, bit w_held, bit reads_full, bit writes_full, bit access_first,
                            bit setup_first, bit pslverr);
    aw_wait           = aw_held;
    w_wait            = w_held;
    rd_full           = reads_full;
    wr_full           = writes_full;
    access_at_release = access_first;
    setup_at_release  = setup_first;
    slave_error       = pslverr;
    cg_ports.sample();
  endfunction

  function void sample_plan(bit phase_3_start, bit short_frame, bit lost_sync, bit dropped, bit data_error,
                            bit header_error, bit apb_reset, bit axi_reset);
    start_phase_3   = phase_3_start;
    short_in_record = short_frame;
    lost_in_record  = lost_sync;
    drop            = dropped;
    data_slverr     = data_error;
    header_slverr   = header_error;
    reset_apb       = apb_reset;
    reset_axi       = axi_reset;
    cg_plan.sample();
  endfunction

  function void sample_job(int status_code, int n, bit first, bit last, int place, bit bmode_en, bit cplx_en,
                           int angle);
    code      = status_code;
    size_n    = n;
    frame_pos = (first && last) ? 0 : (first ? 1 : (last ? 3 : 2));
    placement = place;
    options   = {30'd0, cplx_en, bmode_en};
    angle_bin = (angle <= -5461) ? 0 : (angle < 0 ? 1 : (angle == 0 ? 2 : (angle < 5461 ? 3 : 4)));
    cg_job.sample();
  endfunction

  function void sample_afe(int fault_kind, int phase, int scene_kind);
    afe_fault   = fault_kind;
    start_phase = phase;
    scene       = scene_kind;
    cg_afe.sample();
  endfunction

  function void sample_mem(int client, int response);
    mem_fault = client;
    resp      = response;
    cg_mem.sample();
  endfunction

  function void sample_round(int control_kind, int kind);
    control    = control_kind;
    round_kind = kind;
    cg_round.sample();
  endfunction

endclass
