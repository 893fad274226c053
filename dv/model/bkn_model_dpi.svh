// Reference model DPI-C imports

// Memory image and passes
import "DPI-C" function void bkn_dpi_reset();
import "DPI-C" function void bkn_dpi_mem_write32(
  input longint address,
  input int unsigned data
);
import "DPI-C" function int unsigned bkn_dpi_mem_read32(input longint address);
import "DPI-C" function int bkn_dpi_begin_pass(input longint descriptor_address);
import "DPI-C" function int bkn_dpi_begin_pass_words(
  input bit [ 2047:0] descriptor,
  input bit [32767:0] states
);
import "DPI-C" function int bkn_dpi_push_beat(
  input bit [255:0] tdata,
  input bit [39:0] tuser,
  input int tlast
);
import "DPI-C" function int bkn_dpi_finish_pass();
import "DPI-C" function int unsigned bkn_dpi_counter(input int counter);

// Expected lists
import "DPI-C" function int bkn_dpi_domains();
import "DPI-C" function int bkn_dpi_tile_count(
  input int tile_x,
  input int tile_y
);
import "DPI-C" function int unsigned bkn_dpi_tile_prim(
  input int tile_x,
  input int tile_y,
  input int index
);
import "DPI-C" function void bkn_dpi_tile_record(
  input int tile_x,
  input int tile_y,
  input int index,
  output bit [255:0] record
);
import "DPI-C" function int bkn_dpi_large_count(input int domain);
import "DPI-C" function int unsigned bkn_dpi_large_prim(
  input int domain,
  input int index
);
import "DPI-C" function void bkn_dpi_large_record(
  input int domain,
  input int index,
  output bit [255:0] record
);

// Lists read back from the design's memory image
import "DPI-C" function void bkn_dpi_design_write32(
  input longint address,
  input int unsigned data
);
import "DPI-C" function void bkn_dpi_design_clear();
import "DPI-C" function void bkn_dpi_collect_clear();
import "DPI-C" function int bkn_dpi_collect_domain(input int domain);
import "DPI-C" function int bkn_dpi_compare_lists();
import "DPI-C" function int bkn_dpi_write_list_image();

// Expected pixels, depth and stencil
import "DPI-C" function void bkn_dpi_pixel(
  input int target,
  input int x,
  input int y,
  output bit [63:0] value
);
import "DPI-C" function void bkn_dpi_sample_color(
  input int target,
  input int x,
  input int y,
  input int sample,
  output bit [63:0] value
);
import "DPI-C" function int unsigned bkn_dpi_depth(
  input int x,
  input int y,
  input int sample
);
import "DPI-C" function int bkn_dpi_stencil(
  input int x,
  input int y,
  input int sample
);

// Test shader and single operations
import "DPI-C" function void bkn_dpi_shader(
  input int unsigned prim_id,
  input int state_id,
  input int x,
  input int y,
  input int target,
  output bit [127:0] result
);
import "DPI-C" function void bkn_dpi_blend(
  input int format,
  input int unsigned blend_word,
  input bit [127:0] constant,
  input bit [63:0] source,
  input bit [63:0] destination,
  output bit [63:0] result
);
import "DPI-C" function void bkn_dpi_resolve(
  input int format,
  input int samples,
  input bit [255:0] values,
  output bit [63:0] result
);
import "DPI-C" function int unsigned bkn_dpi_depth_sum(
  input int unsigned c,
  input int unsigned a,
  input int unsigned b,
  input int dx,
  input int dy,
  input int d24
);
