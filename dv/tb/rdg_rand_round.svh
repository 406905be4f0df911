// =============================================================================
// rdg_rand_round.svh : random AFE scenes, faults and round settings
// =============================================================================

// -----------------------------------------------------------------------------
// Echo scene of one acquisition
// -----------------------------------------------------------------------------
class rdg_scene;

  typedef enum int {
    SCENE_QUIET,
    SCENE_NOISE,
    SCENE_POINTS,
    SCENE_SPECKLE
  } kind_e;

  typedef enum int {
    AFE_CLEAN,
    AFE_SHORT_FRAME,
    AFE_LOST_SYNC,
    AFE_STROBE_STOP,
    AFE_RESTART,
    AFE_OVERRANGE
  } fault_e;

  localparam real PITCH_M   = 5033.0 / 16777216.0;
  localparam real FS_HZ     = 19531.0 * 1024.0;
  localparam real SPEED     = 1540.0;
  localparam int  MAX_SCATTERERS = 48;

  // Context
  int               instants = 256;
  bit               no_restart;
  bit               clean_only;

  rand kind_e       kind;
  rand fault_e      fault;
  rand int          angle_mdeg;
  rand int          amplitude;
  rand int          scatterers;
  rand int          x_um     [MAX_SCATTERERS];
  rand int          z_um     [MAX_SCATTERERS];
  rand int          weight   [MAX_SCATTERERS];
  rand int          start_phase;
  rand int          fault_at;
  rand int          fault_length;
  rand int          fault_phase;
  rand bit [63:0]   ovr_channels;

  // Payload, sized and filled in post_randomize
  int               sample[][NUM_CH];

  constraint c_kind {
    kind dist {SCENE_QUIET := 5, SCENE_NOISE := 25, SCENE_POINTS := 40, SCENE_SPECKLE := 30};
    angle_mdeg inside {[-30000 : 30000]};
    amplitude dist {[200 : 2000] :/ 40, [2001 : 6000] :/ 50, [6001 : 8191] :/ 10};
    scatterers inside {[1 : MAX_SCATTERERS]};
    kind == SCENE_POINTS -> scatterers <= 6;
    foreach (x_um[i]) x_um[i] inside {[-9600 : 9600]};
    foreach (z_um[i]) z_um[i] inside {[1000 : 60000]};
    foreach (z_um[i]) z_um[i] <= 38 * instants;
    foreach (weight[i]) weight[i] inside {[-1000 : 1000]};
  }

  constraint c_fault {
    fault dist {AFE_CLEAN := 85, AFE_SHORT_FRAME := 5, AFE_LOST_SYNC := 5, AFE_STROBE_STOP := 5,
                AFE_RESTART := 5, AFE_OVERRANGE := 5};
    start_phase inside {[0 : AFE_PHASES - 1]};
    fault_at inside {[40 : instants - 8]};
    fault_length inside {[2 : 64]};
    fault_phase inside {[1 : AFE_PHASES - 1]};
    no_restart -> fault != AFE_RESTART;
    clean_only -> fault inside {AFE_CLEAN, AFE_OVERRANGE};
  }

  function void post_randomize();
    sample = new[instants];
    foreach (sample[n, ch]) sample[n][ch] = 0;
    case (kind)
      SCENE_NOISE: foreach (sample[n, ch]) sample[n][ch] = $urandom_range(2 * amplitude, 0) - amplitude;
      SCENE_POINTS, SCENE_SPECKLE: add_echoes();
      default: ;
    endcase
  endfunction

  // Plane-wave transmit at the scene angle, receive at each element, with a
  // Gaussian pulse on the fs/4 carrier
  function void add_echoes();
    real theta = real'(angle_mdeg) * 3.14159265358979 / 180000.0;
    real samples_per_m = FS_HZ / SPEED;
    for (int s = 0; s < scatterers; s++) begin
      real x = real'(x_um[s]) * 1.0e-6;
      real z = real'(z_um[s]) * 1.0e-6;
      real a = (kind == SCENE_POINTS) ? real'(amplitude) : real'(amplitude) * real'(weight[s]) / 4000.0;
      real tx = z * $cos(theta) + x * $sin(theta);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        real xe = (real'(ch) - 31.5) * PITCH_M;
        real t = (tx + $sqrt(z * z + (x - xe) * (x - xe))) * samples_per_m;
        int first = int'($floor(t)) - 8;
        for (int n = (first < 0 ? 0 : first); n < first + 17 && n < instants; n++) begin
          real d = real'(n) - t;
          real v = a * $exp(-d * d / 8.0) * $cos(3.14159265358979 / 2.0 * d);
          int sum = sample[n][ch] + int'(v);
          sample[n][ch] = (sum > 8191) ? 8191 : ((sum < -8192) ? -8192 : sum);
        end
      end
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Settings of one round of acquisitions and jobs
// -----------------------------------------------------------------------------
class rdg_round;

  typedef enum int {
    CTRL_NONE,
    CTRL_ABORT,
    CTRL_RESET,
    CTRL_ACQ_WRITES,
    CTRL_FRAME_WRITES
  } control_e;

  typedef enum int {
    MEM_NONE,
    MEM_ACQ_DATA,
    MEM_ACQ_HEADER,
    MEM_DMA_READ,
    MEM_DMA_WRITE,
    MEM_COMP_READ,
    MEM_COMP_WRITE,
    MEM_IMAGE_WRITE,
    MEM_STATUS,
    MEM_FETCH
  } mem_fault_e;

  // Context
  int               free_slots;
  int               max_jobs = 6;
  bit               pass4_faults;
  int               force_mem = -1;
  int               force_control = -1;

  rand int          acquisitions;
  rand int          jobs;
  rand int          extra_jobs;
  rand bit          overlap;
  rand bit          full_ring;
  rand control_e    control;
  rand mem_fault_e  mem_fault;
  rand bit          decerr;
  rand int          aw_ready_pct;
  rand int          w_ready_pct;
  rand int          ar_ready_pct;
  rand int          r_gap_pct;
  rand int          rd_lat_min;
  rand int          rd_lat_max;
  rand int          b_lat_min;
  rand int          b_lat_max;
  rand int          stale_jobs;
  rand int          control_delay;

  constraint c_counts {
    full_ring dist {0 := 9, 1 := 1};
    if (full_ring) {
      acquisitions == free_slots + 1;
      overlap == 1'b0;
    } else {
      acquisitions dist {0 := 1, [1 : 4] :/ 9};
      acquisitions <= free_slots;
    }
    extra_jobs dist {0 := 8, -1 := 1, 1 := 1};
    jobs inside {[0 : max_jobs]};
    jobs == acquisitions + extra_jobs;
    overlap dist {0 := 4, 1 := 6};
    stale_jobs dist {0 := 8, 1 := 2};
    stale_jobs <= jobs;
  }

  // Writes keep to the bus service that the acquisition writer needs, so
  // that no acquisition is lost to the memory. Reads are free.
  constraint c_memory {
    aw_ready_pct inside {[50 : 100]};
    w_ready_pct inside {[70 : 100]};
    ar_ready_pct inside {[10 : 100]};
    r_gap_pct inside {[0 : 60]};
    rd_lat_min inside {[1 : 40]};
    rd_lat_max inside {[1 : 160]};
    rd_lat_max >= rd_lat_min;
    b_lat_min inside {[1 : 30]};
    b_lat_max inside {[1 : 40]};
    b_lat_max >= b_lat_min;
  }

  // A forced setting replaces its dist instead of joining it, because the
  // solver of Verilator fixes the bucket of every dist before it solves,
  // and a bucket that misses the forced value leaves the round unsatisfiable
  constraint c_faults {
    if (force_control >= 0) {
      int'(control) == force_control;
    } else {
      control dist {CTRL_NONE := 60, CTRL_ABORT := 10, CTRL_RESET := 5, CTRL_ACQ_WRITES := 15, CTRL_FRAME_WRITES := 10};
    }
    if (force_mem >= 0) {
      int'(mem_fault) == force_mem;
    } else {
      mem_fault dist {MEM_NONE := 70, [MEM_ACQ_DATA : MEM_FETCH] :/ 30};
    }
    !pass4_faults -> !(mem_fault inside {MEM_COMP_READ, MEM_COMP_WRITE, MEM_IMAGE_WRITE});
    control_delay inside {[0 : 20000]};
    control == CTRL_ACQ_WRITES -> overlap == 1'b1 && acquisitions > 0;
    control == CTRL_ABORT -> overlap == 1'b0;
  }

endclass
