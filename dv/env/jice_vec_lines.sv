// jice_vec_lines: the data lines of a vector file of dv/tests/cases, for the vector readers.
// Function: read() gives every line of a file but the empty ones and the comment lines ('#'
//           first), each with its line number. A file that cannot be opened is an error
//           ("cannot open <kind> <path>"): the test that needs the file fails.
class jice_vec_lines;

  // Returns 0 when the file cannot be opened.
  static function bit read(string path, string kind, output string lines[$],
                           output int unsigned nums[$]);
    int          fd;
    int          n;
    int unsigned line_no;
    string       line;
    lines = {};
    nums  = {};
    fd    = $fopen(path, "r");
    if (fd == 0) begin
      jice_tb_log::error({"cannot open ", kind, " ", path});
      return 1'b0;
    end
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      n    = $fgets(line, fd);
      if (n == 0) break;
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      lines.push_back(line);
      nums.push_back(line_no);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

endclass : jice_vec_lines
