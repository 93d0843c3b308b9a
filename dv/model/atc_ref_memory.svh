// Line images: backing memory and expected contents

// Memory starts as a hash of line address, beat and word, so tests need no
// initial image and every line and beat reads differently.
function automatic logic [255:0] atc_ref_init_beat(logic [41:0] line, int beat);
  logic [255:0] value;
  for (int word = 0; word < 8; word++) begin
    logic [63:0] x;
    x = {line, 18'd0, beat[0], word[2:0]} ^ 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    value[32*word+:32] = x[31:0];
  end
  return value;
endfunction

function automatic logic [511:0] atc_ref_init_line(logic [41:0] line);
  return {atc_ref_init_beat(line, 1), atc_ref_init_beat(line, 0)};
endfunction

function automatic logic [511:0] atc_ref_merge(logic [511:0] old_value, logic [511:0] data,
                                               logic [63:0] strb);
  logic [511:0] value = old_value;
  for (int i = 0; i < REF_LINE_BYTES; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
  return value;
endfunction

// Sparse image of 64-byte lines, keyed by address bits [47:6]. Lines never
// written read as the initial hash.
class atc_ref_memory;
  protected logic [511:0] image[logic [41:0]];

  function void clear();
    image.delete();
  endfunction

  function atc_ref_memory clone();
    atc_ref_memory copy = new();
    copy.image = image;
    return copy;
  endfunction

  function bit written(logic [41:0] key);
    return image.exists(key);
  endfunction

  function logic [511:0] get_line(logic [41:0] key);
    if (image.exists(key)) return image[key];
    return atc_ref_init_line(key);
  endfunction

  function void set_line(logic [41:0] key, logic [511:0] value);
    image[key] = value;
  endfunction

  function void merge_line(logic [41:0] key, logic [511:0] data, logic [63:0] strb);
    if (strb != 0) image[key] = atc_ref_merge(get_line(key), data, strb);
  endfunction

  function logic [255:0] read_beat(logic [47:0] line_addr, int beat);
    logic [511:0] value = get_line(line_addr[47:6]);
    return beat[0] ? value[511:256] : value[255:0];
  endfunction

  function void write_beat(logic [47:0] line_addr, int beat, logic [255:0] data, logic [31:0] strb);
    logic [63:0] line_strb = beat[0] ? {strb, 32'd0} : {32'd0, strb};
    merge_line(line_addr[47:6], beat[0] ? {data, 256'd0} : {256'd0, data}, line_strb);
  endfunction

  function void get_keys(ref logic [41:0] keys[$]);
    keys.delete();
    foreach (image[key]) keys.push_back(key);
  endfunction
endclass
