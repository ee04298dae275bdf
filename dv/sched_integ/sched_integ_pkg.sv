package sched_integ_pkg;

  import cpn_model_pkg::check_fail;

  // flash contents written by the pattern tool, as its manifest names them
  class flash_manifest;
    int unsigned      patterns;
    int unsigned      frames;
    int unsigned      flip_frame;
    int unsigned      flips;
    bit [31:0]        prog[string];
    int unsigned      index[string];
    bit [31:0]        image_addr[string];
    int unsigned      image_words[string];
    bit [31:0]        error_addr[string];
    int unsigned      inject_split;
    bit [47:0]        lbist_seed;
    int unsigned      lbist_patterns;
    bit [255:0]       lbist_mask;
    bit [63:0]        lbist_signature;

    function bit read(string path);
      int fd;
      string line;
      string key;
      string name;
      string label;
      bit [31:0] value;
      int unsigned count;
      int code;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        check_fail($sformatf("manifest %s cannot be opened", path));
        return 1'b0;
      end
      while ($fgets(line, fd) != 0) begin
        if (line.len() < 2 || line[0] == "#") continue;
        code = $sscanf(line, "%s", key);
        case (key)
          "patterns": code = $sscanf(line, "patterns %d", patterns) + 1;
          "frames": code = $sscanf(line, "frames %d", frames) + 1;
          "flip_frame": code = $sscanf(line, "flip_frame %d", flip_frame) + 1;
          "flips": code = $sscanf(line, "flips %d", flips) + 1;
          "prog": begin
            code = $sscanf(line, "prog %s %h", name, value);
            prog[name] = value;
          end
          "index": begin
            code = $sscanf(line, "index %s %s %d", name, label, count) - 1;
            index[{name, ".", label}] = count;
          end
          "image": begin
            code = $sscanf(line, "image %s %h %d", name, value, count) - 1;
            image_addr[name] = value;
            image_words[name] = count;
          end
          "error": begin
            code = $sscanf(line, "error %s %h", name, value);
            error_addr[name] = value;
          end
          "inject": code = $sscanf(line, "inject split %d", inject_split) + 1;
          "lbist": begin
            code = $sscanf(line, "lbist %h %d %h %h", lbist_seed, lbist_patterns, lbist_mask,
                           lbist_signature) - 2;
          end
          default: code = 0;
        endcase
        if (code != 2) begin
          check_fail($sformatf("manifest %s: unparsed line '%s'", path, line));
          $fclose(fd);
          return 1'b0;
        end
      end
      $fclose(fd);
      if (patterns == 0 || frames == 0 || !prog.exists("compare") || inject_split == 0 || lbist_patterns == 0) begin
        check_fail($sformatf("manifest %s is incomplete", path));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function int unsigned at(string name, string label);
      if (!index.exists({name, ".", label})) begin
        check_fail($sformatf("manifest has no command %s of program %s", label, name));
        return 32'hFFFF_FFFF;
      end
      return index[{name, ".", label}];
    endfunction
  endclass

endpackage
