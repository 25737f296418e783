// Names the coverage data file after the run's test folder.
module btn_cov_file;

  string path;
  string folder;

  // +test=DIR gives DIR/coverage.dat and +log=DIR/FILE gives DIR/coverage.dat.
  // The runners start every simulation in one working folder, so the default
  // name would be overwritten by each run.
  initial begin
    if ($value$plusargs("test=%s", path)) begin
      folder = path;
    end else if ($value$plusargs("log=%s", path)) begin
      folder = ".";
      for (int i = path.len() - 1; i >= 0; i--) begin
        if (path.getc(i) == "/") begin
          folder = path.substr(0, i - 1);
          break;
        end
      end
    end
    if (folder.len() > 0) begin
      $c("Verilated::threadContextp()->coverageFilename(", folder, " + \"/coverage.dat\");");
    end
  end

endmodule
