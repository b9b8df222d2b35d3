// Images of the array's memories for the top-level testbench's backdoor load and read-back
`timescale 1ns / 1ps

package chw_backdoor_pkg;

  // Widest memory word with its padding (seven 39-bit slices)
  localparam int unsigned IMAGE_W = 512;

  typedef logic [IMAGE_W-1:0] image_word_t;

  typedef struct {
    int unsigned depth;
    int unsigned width;
  } shape_t;

  // One image a memory, by the hierarchical name of its backdoor instance. A fetch copies every
  // memory into its image, and a store copies the images marked dirty back into their memories.
  shape_t shapes[string];
  image_word_t images[string][];
  bit dirty[string];

  event fetch_request;
  event store_request;
  int unsigned servers = 0;
  int unsigned served = 0;

  function automatic void add_memory(input string path, input int unsigned depth, input int unsigned width);
    shape_t shape;
    shape.depth = depth;
    shape.width = width;
    shapes[path] = shape;
    images[path] = new[depth];
    dirty[path] = 1'b0;
  endfunction

  // Each copying process counts itself once at time 0 and once for every request it serves
  function automatic void add_server();
    servers++;
  endfunction

  function automatic void served_one();
    served++;
  endfunction

  // Both requests complete in the time step they are made
  task automatic fetch();
    served = 0;
    ->fetch_request;
    wait (served == servers);
  endtask

  task automatic store();
    served = 0;
    ->store_request;
    wait (served == servers);
    foreach (dirty[path]) dirty[path] = 1'b0;
  endtask

endpackage
