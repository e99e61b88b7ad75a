// COVER LOG
// A cover point's hit count is appended to the file named by +cover_log when
// the run ends. The coverage target adds up these files over the runs of
// make test.
function automatic void cover_log(string label, longint unsigned count);
  string path;
  int    file;
  if (!$value$plusargs("cover_log=%s", path)) return;
  file = $fopen(path, "a");
  if (file == 0) begin
    $error("cover log %s cannot be opened", path);
    return;
  end
  $fdisplay(file, "%s %0d", label, count);
  $fclose(file);
endfunction
