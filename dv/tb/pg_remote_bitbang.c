#include <arpa/inet.h>
#include <errno.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <time.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PG_RBB_NONE (-1)
#define PG_RBB_CLOSED (-2)

static int listen_fd = -1;
static int client_fd = -1;
static char input[4096];
static int input_length = 0;
static int input_next = 0;
static struct timespec last_activity;

static void mark_activity(void) { clock_gettime(CLOCK_MONOTONIC, &last_activity); }

static int set_nonblocking(int fd) {
  int flags = fcntl(fd, F_GETFL, 0);
  if (flags < 0) return -1;
  return fcntl(fd, F_SETFL, flags | O_NONBLOCK);
}

// port 0 takes any free port. The settings file is written under another name and then
// renamed, so that the run script never reads half of it
int pg_rbb_listen(int port, const char *settings_path, const char *settings_text) {
  struct sockaddr_in address;
  socklen_t length = sizeof(address);
  int reuse = 1;
  char temporary[4096];
  FILE *file;

  listen_fd = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd < 0) {
    perror("remote_bitbang: socket");
    return -1;
  }
  setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &reuse, sizeof(reuse));
  memset(&address, 0, sizeof(address));
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = htons((unsigned short)port);
  if (bind(listen_fd, (struct sockaddr *)&address, sizeof(address)) < 0 || listen(listen_fd, 1) < 0 ||
      set_nonblocking(listen_fd) < 0 || getsockname(listen_fd, (struct sockaddr *)&address, &length) < 0) {
    perror("remote_bitbang: bind");
    close(listen_fd);
    listen_fd = -1;
    return -1;
  }
  port = ntohs(address.sin_port);

  snprintf(temporary, sizeof(temporary), "%s.part", settings_path);
  file = fopen(temporary, "w");
  if (file == NULL) {
    perror("remote_bitbang: settings file");
    return -1;
  }
  fprintf(file, "%sset pg_port %d\n", settings_text, port);
  if (fclose(file) != 0 || rename(temporary, settings_path) != 0) {
    perror("remote_bitbang: settings file");
    return -1;
  }
  mark_activity();
  return port;
}

// never waits for a command
int pg_rbb_poll(void) {
  ssize_t received;
  int one = 1;

  if (client_fd < 0) {
    if (listen_fd < 0) return PG_RBB_CLOSED;
    client_fd = accept(listen_fd, NULL, NULL);
    if (client_fd < 0) return PG_RBB_NONE;
    set_nonblocking(client_fd);
    setsockopt(client_fd, IPPROTO_TCP, TCP_NODELAY, &one, sizeof(one));
    mark_activity();
  }
  if (input_next < input_length) return (unsigned char)input[input_next++];

  received = recv(client_fd, input, sizeof(input), 0);
  if (received > 0) {
    input_length = (int)received;
    input_next = 1;
    mark_activity();
    return (unsigned char)input[0];
  }
  if (received < 0 && (errno == EAGAIN || errno == EWOULDBLOCK || errno == EINTR)) return PG_RBB_NONE;
  return PG_RBB_CLOSED;
}

// answer to a read request
int pg_rbb_send(int value) {
  char answer = value ? '1' : '0';
  while (client_fd >= 0) {
    ssize_t sent = send(client_fd, &answer, 1, MSG_NOSIGNAL);
    if (sent == 1) return 0;
    if (sent < 0 && errno != EAGAIN && errno != EWOULDBLOCK && errno != EINTR) break;
  }
  return -1;
}

// wall-clock time since the socket opened or the last command arrived
int pg_rbb_idle_ms(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (int)(1000 * (now.tv_sec - last_activity.tv_sec) + (now.tv_nsec - last_activity.tv_nsec) / 1000000);
}

void pg_rbb_close(void) {
  if (client_fd >= 0) close(client_fd);
  if (listen_fd >= 0) close(listen_fd);
  client_fd = -1;
  listen_fd = -1;
  input_length = 0;
  input_next = 0;
}

#ifdef __cplusplus
}
#endif
